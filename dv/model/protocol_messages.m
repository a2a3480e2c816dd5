-- Worker and engine retry protocol on one slot (range 1)

const
  TOPOLOGY : 2;      -- 1 flat root, 2 inner node with two workers, 3 root with inner node and worker
  CHUNKS : 3;        -- chunks each worker reduces
  CAPACITY : 2;      -- frames a link holds
  NETWORK : 3;       -- frames all links hold together
  PENDING : 2;       -- line writes in flight in one engine
  FIX_OVERWRITE : true;  -- an overwrite clears result-ready until its lines are written

type
  Node : 0..3;
  Worker : 0..1;
  Engine : 2..3;
  Rank : 0..1;
  Chunk : 0..CHUNKS;
  Seq : 0..CHUNKS-1;
  Epoch : 0..1;
  Copy : 0..1;
  Count : 0..2;

  Kind : enum { CONTRIB, RESULT, NACK };
  Reason : enum { STALE_EPOCH, RESULT_LOST, NO_JOB };
  HeldState : enum { NONE, DONE, PARTIAL_SENT };

  -- Leaf contributions that a value holds, and whether a root has finished it
  Data : record
    seen : array [Worker] of boolean;
    final : boolean;
  end;

  Frame : record
    kind : Kind;
    seq : Seq;
    epoch : Epoch;
    rank : Rank;
    reason : Reason;
    data : Data;
  end;

  Link : record
    count : 0..CAPACITY;
    frames : array [0..CAPACITY-1] of Frame;
  end;

  Write : record
    copy : Copy;
    data : Data;
    first : boolean;
    completes : boolean;
    overwrite : boolean;
  end;

  AccRound : record
    present : boolean;
    epoch : Epoch;
    seq : Seq;
    seen : array [Rank] of boolean;
    count : Count;
    copy : Copy;
    open : boolean;
  end;

  HeldRound : record
    state : HeldState;
    epoch : Epoch;
    seq : Seq;
    copy : Copy;
    ready : boolean;
  end;

  EngineState : record
    epoch : Epoch;
    members : array [Rank] of boolean;
    member_count : Count;
    parent_epoch : Epoch;
    epoch_changed : boolean;
    acc : AccRound;
    held : HeldRound;
    copies : array [Copy] of Data;
    writes : array [0..PENDING-1] of Write;
    write_count : 0..PENDING;
  end;

  WorkerState : record
    chunk : Chunk;
    epoch : Epoch;
    active : boolean;
  end;

var
  link : array [Node] of array [Node] of Link;
  workers : array [Worker] of WorkerState;
  engines : array [Engine] of EngineState;

-- TOPOLOGY

function IsInner(e : Engine) : boolean;
begin
  return TOPOLOGY != 1 & e = 2;
end;

function EngineUsed(e : Engine) : boolean;
begin
  return TOPOLOGY != 1 | e = 2;
end;

function ParentOfWorker(w : Worker) : Engine;
begin
  if TOPOLOGY = 3 & w = 1 then return 3; end;
  return 2;
end;

function RankOfWorker(w : Worker) : Rank;
begin
  if TOPOLOGY = 3 then return w; end;
  return w;
end;

-- Node that holds a rank of an engine's job
function MemberNode(e : Engine; r : Rank) : Node;
begin
  if e = 3 & r = 0 then return 2; end;
  return r;
end;

-- Sequences never wrap in the model, so serial order is plain order
function Newer(a : Seq; b : Seq) : boolean;
begin
  return a > b;
end;

-- CHANNELS

function Field(present : boolean; v : 0..3) : 0..4;
begin
  if present then return v + 1; end;
  return 0;
end;

-- Frames in a link are kept sorted, so that two orders of one set are one state
function Key(f : Frame) : 0..100000;
var k : 0..100000;
begin
  k := Field(!isundefined(f.kind), 0);
  if !isundefined(f.kind) then
    switch f.kind
    case CONTRIB: k := 1;
    case RESULT: k := 2;
    else k := 3;
    end;
  end;
  k := k * 5 + Field(!isundefined(f.seq), f.seq);
  k := k * 5 + Field(!isundefined(f.epoch), f.epoch);
  k := k * 5 + Field(!isundefined(f.rank), f.rank);
  if !isundefined(f.reason) then
    k := k * 5 + 1;
    if f.reason = RESULT_LOST then k := k + 1; end;
  else
    k := k * 5;
  end;
  if !isundefined(f.data.final) then
    k := k * 3 + 1;
    if f.data.final then k := k + 1; end;
    for w : Worker do
      k := k * 2;
      if f.data.seen[w] then k := k + 1; end;
    end;
  else
    k := k * 12;
  end;
  return k;
end;

procedure Insert(var l : Link; f : Frame);
var i : 0..CAPACITY;
begin
  i := l.count;
  while i > 0 & Key(l.frames[i - 1]) > Key(f) do
    l.frames[i] := l.frames[i - 1];
    i := i - 1;
  end;
  l.frames[i] := f;
  l.count := l.count + 1;
end;

procedure Remove(var l : Link; i : 0..CAPACITY-1);
begin
  for j : 0..CAPACITY-2 do
    if j >= i then
      l.frames[j] := l.frames[j + 1];
    end;
  end;
  undefine l.frames[CAPACITY-1];
  l.count := l.count - 1;
end;

function InFlight() : 0..16;
var n : 0..16;
begin
  n := 0;
  for a : Node do
    for b : Node do
      n := n + link[a][b].count;
    end;
  end;
  return n;
end;

function Room(src : Node; dst : Node) : boolean;
begin
  return link[src][dst].count < CAPACITY & InFlight() < NETWORK;
end;

procedure Send(src : Node; dst : Node; f : Frame);
begin
  -- A frame that finds its link full is lost, like any other loss
  if Room(src, dst) then
    Insert(link[src][dst], f);
  end;
end;

function InLink(src : Node; dst : Node; f : Frame) : boolean;
begin
  for i : 0..CAPACITY-1 do
    if i < link[src][dst].count then
      if link[src][dst].frames[i] = f then return true; end;
    end;
  end;
  return false;
end;

-- ENGINE OUTPUTS

procedure SendResult(e : Engine; dst : Node; s : Seq; d : Data);
var f : Frame;
begin
  undefine f;
  f.kind := RESULT;
  f.seq := s;
  f.data := d;
  Send(e, dst, f);
end;

procedure SendNack(e : Engine; dst : Node; s : Seq; r : Reason);
var f : Frame;
begin
  undefine f;
  f.kind := NACK;
  f.seq := s;
  f.epoch := engines[e].epoch;
  f.reason := r;
  Send(e, dst, f);
end;

procedure SendPartialUp(e : Engine);
var f : Frame;
begin
  undefine f;
  f.kind := CONTRIB;
  f.seq := engines[e].held.seq;
  f.epoch := engines[e].parent_epoch;
  f.rank := 0;
  f.data := engines[e].copies[engines[e].held.copy];
  Send(e, 3, f);
end;

procedure MulticastDown(e : Engine; s : Seq);
begin
  for r : Rank do
    if engines[e].members[r] then
      SendResult(e, MemberNode(e, r), s, engines[e].copies[engines[e].held.copy]);
    end;
  end;
end;

-- OWNERSHIP CHECKS

-- A member still needs round s if it has not yet received its result
function MemberNeeds(e : Engine; r : Rank; s : Seq) : boolean;
var n : Node;
begin
  n := MemberNode(e, r);
  if n <= 1 then
    if !workers[n].active then return false; end;
    return workers[n].chunk <= s;
  end;
  if engines[n].held.state = NONE then return true; end;
  return !(Newer(engines[n].held.seq, s) |
           (engines[n].held.seq = s & engines[n].held.state = DONE));
end;

procedure FreeHeld(e : Engine);
begin
  if engines[e].held.state != NONE then
    for r : Rank do
      assert !(engines[e].members[r] & MemberNeeds(e, r, engines[e].held.seq))
        "held round freed while a member still needs it";
    end;
  end;
end;

-- ACCUMULATOR

procedure QueueWrite(e : Engine; c : Copy; d : Data; first : boolean; completes : boolean; overwrite : boolean);
var n : 0..PENDING;
begin
  n := engines[e].write_count;
  assert n < PENDING "write queue overflow";
  engines[e].writes[n].copy := c;
  engines[e].writes[n].data := d;
  engines[e].writes[n].first := first;
  engines[e].writes[n].completes := completes;
  engines[e].writes[n].overwrite := overwrite;
  engines[e].write_count := n + 1;
end;

-- Round done: the last line of the completing or overwriting group is written
procedure RoundDone(e : Engine; w : Write);
begin
  assert engines[e].held.state != NONE & engines[e].held.copy = w.copy
    "round done for a copy that is not held";
  engines[e].held.ready := true;
  if w.overwrite then
    MulticastDown(e, engines[e].held.seq);
  elsif IsInner(e) then
    SendPartialUp(e);
  else
    engines[e].copies[w.copy].final := true;
    MulticastDown(e, engines[e].held.seq);
  end;
end;

procedure ApplyWrite(e : Engine);
var w : Write;
begin
  w := engines[e].writes[0];
  if w.first | w.overwrite then
    engines[e].copies[w.copy] := w.data;
  else
    for k : Worker do
      assert !(w.data.seen[k] & engines[e].copies[w.copy].seen[k])
        "contribution counted twice";
      engines[e].copies[w.copy].seen[k] := engines[e].copies[w.copy].seen[k] | w.data.seen[k];
    end;
  end;
  for i : 0..PENDING-2 do
    engines[e].writes[i] := engines[e].writes[i + 1];
  end;
  undefine engines[e].writes[PENDING-1];
  engines[e].write_count := engines[e].write_count - 1;
  if w.completes then
    RoundDone(e, w);
  end;
end;

-- DECISION TABLE

procedure CompleteRound(e : Engine);
begin
  FreeHeld(e);
  engines[e].acc.open := false;
  engines[e].held.epoch := engines[e].acc.epoch;
  engines[e].held.seq := engines[e].acc.seq;
  engines[e].held.copy := engines[e].acc.copy;
  engines[e].held.ready := false;
  if IsInner(e) then
    engines[e].held.state := PARTIAL_SENT;
  else
    engines[e].held.state := DONE;
  end;
end;

procedure DecideNack(e : Engine; f : Frame);
begin
  if IsInner(e) & engines[e].held.state = PARTIAL_SENT & engines[e].held.seq = f.seq then
    engines[e].parent_epoch := f.epoch;
    if engines[e].held.ready then
      SendPartialUp(e);
    end;
  end;
end;

procedure DecideResult(e : Engine; f : Frame);
begin
  if IsInner(e) & engines[e].held.state = PARTIAL_SENT & engines[e].held.seq = f.seq &
     engines[e].held.ready then
    engines[e].held.state := DONE;
    if FIX_OVERWRITE then
      engines[e].held.ready := false;
    end;
    QueueWrite(e, engines[e].held.copy, f.data, false, true, true);
  end;
end;

procedure DecideContrib(e : Engine; src : Node; f : Frame);
var held_match : boolean;
var acc_match : boolean;
var newest : Seq;
var c : Copy;
begin
  held_match := engines[e].held.state != NONE &
                engines[e].held.epoch = f.epoch & engines[e].held.seq = f.seq;
  acc_match := engines[e].acc.present &
               engines[e].acc.epoch = f.epoch & engines[e].acc.seq = f.seq;

  -- rows 4 to 7
  if f.epoch > engines[e].epoch then
    return;
  end;
  if held_match & engines[e].held.ready then
    if engines[e].held.state = PARTIAL_SENT then
      SendPartialUp(e);
    else
      SendResult(e, src, f.seq, engines[e].copies[engines[e].held.copy]);
    end;
    return;
  end;
  if held_match then
    return;
  end;
  if f.epoch < engines[e].epoch then
    if engines[e].held.state != NONE & Newer(engines[e].held.seq, f.seq) then
      SendNack(e, src, f.seq, RESULT_LOST);
    else
      SendNack(e, src, f.seq, STALE_EPOCH);
    end;
    return;
  end;

  -- rows 8 to 11
  if !engines[e].members[f.rank] then
    return;
  end;
  if acc_match & engines[e].acc.seen[f.rank] then
    return;
  end;
  if acc_match then
    assert engines[e].acc.open "accumulate into a closed round";
    engines[e].acc.seen[f.rank] := true;
    engines[e].acc.count := engines[e].acc.count + 1;
    if engines[e].acc.count = engines[e].member_count then
      CompleteRound(e);
      QueueWrite(e, engines[e].acc.copy, f.data, false, true, false);
    else
      QueueWrite(e, engines[e].acc.copy, f.data, false, false, false);
    end;
    return;
  end;
  if engines[e].acc.present & engines[e].acc.epoch = f.epoch then
    newest := engines[e].acc.seq;
    if engines[e].acc.open & Newer(f.seq, engines[e].acc.seq) then
      return;
    end;
    if Newer(newest, f.seq) then
      return;
    end;
  end;

  -- row 12
  if engines[e].held.state != NONE then
    c := 1 - engines[e].held.copy;
  else
    c := 0;
  end;
  undefine engines[e].acc;
  engines[e].acc.present := true;
  engines[e].acc.epoch := f.epoch;
  engines[e].acc.seq := f.seq;
  for r : Rank do
    engines[e].acc.seen[r] := (r = f.rank);
  end;
  engines[e].acc.count := 1;
  engines[e].acc.copy := c;
  engines[e].acc.open := true;
  if engines[e].member_count = 1 then
    CompleteRound(e);
    QueueWrite(e, c, f.data, true, true, false);
  else
    QueueWrite(e, c, f.data, true, false, false);
  end;
end;

-- WORKER INPUTS

procedure WorkerReceive(w : Worker; f : Frame);
begin
  if !workers[w].active then return; end;
  if workers[w].chunk = CHUNKS | f.seq < workers[w].chunk then return; end;
  assert f.seq = workers[w].chunk "reply for a chunk not yet sent";
  switch f.kind
  case RESULT:
    assert f.data.final "result is a partial";
    assert f.data.seen[w] "result misses own contribution";
    workers[w].chunk := workers[w].chunk + 1;
    if workers[w].chunk = CHUNKS then
      undefine workers[w].epoch;
    end;
  case NACK:
    assert f.reason = STALE_EPOCH "member lost a result";
    assert f.epoch >= workers[w].epoch "NACK carries an older epoch";
    workers[w].epoch := f.epoch;
  else
    error "contribution sent to a worker";
  end;
end;

-- RULES

ruleset w : Worker do
  rule "worker sends or retransmits"
    workers[w].active & workers[w].chunk < CHUNKS
  ==>
  var f : Frame;
  begin
    undefine f;
    f.kind := CONTRIB;
    f.seq := workers[w].chunk;
    f.epoch := workers[w].epoch;
    f.rank := RankOfWorker(w);
    for k : Worker do
      f.data.seen[k] := (k = w);
    end;
    f.data.final := false;
    if !InLink(w, ParentOfWorker(w), f) then
      Send(w, ParentOfWorker(w), f);
    end;
  end;
end;

ruleset src : Node; dst : Node; i : 0..CAPACITY-1 do
  rule "link loses a frame"
    i < link[src][dst].count
  ==>
  begin
    Remove(link[src][dst], i);
  end;

  rule "link duplicates a frame"
    i < link[src][dst].count & Room(src, dst)
  ==>
  begin
    Insert(link[src][dst], link[src][dst].frames[i]);
  end;

  rule "frame delivered"
    i < link[src][dst].count & (dst <= 1 | engines[dst].write_count < PENDING)
  ==>
  var f : Frame;
  begin
    f := link[src][dst].frames[i];
    Remove(link[src][dst], i);
    if dst <= 1 then
      WorkerReceive(dst, f);
    else
      switch f.kind
      case NACK:
        assert IsInner(dst) "NACK sent to a root";
        DecideNack(dst, f);
      case RESULT:
        assert IsInner(dst) "result sent to a root";
        DecideResult(dst, f);
      else
        DecideContrib(dst, src, f);
      end;
    end;
  end;
end;

ruleset e : Engine do
  rule "bank writes a line"
    EngineUsed(e) & engines[e].write_count > 0
  ==>
  begin
    ApplyWrite(e);
  end;

  rule "epoch change, members kept"
    EngineUsed(e) & !engines[e].epoch_changed
  ==>
  begin
    engines[e].epoch := 1;
    engines[e].epoch_changed := true;
  end;

  rule "epoch change, rank 1 leaves"
    EngineUsed(e) & !engines[e].epoch_changed & engines[e].members[1] & MemberNode(e, 1) <= 1
  ==>
  begin
    engines[e].epoch := 1;
    engines[e].epoch_changed := true;
    engines[e].members[1] := false;
    engines[e].member_count := 1;
    workers[MemberNode(e, 1)].active := false;
    undefine workers[MemberNode(e, 1)].chunk;
    undefine workers[MemberNode(e, 1)].epoch;
  end;
end;

-- START

startstate
begin
  undefine link;
  for a : Node do
    for b : Node do
      link[a][b].count := 0;
    end;
  end;
  undefine engines;
  for w : Worker do
    workers[w].chunk := 0;
    workers[w].epoch := 0;
    workers[w].active := true;
  end;
  for e : Engine do
    if EngineUsed(e) then
      engines[e].epoch := 0;
      engines[e].parent_epoch := 0;
      engines[e].epoch_changed := false;
      engines[e].acc.present := false;
      engines[e].held.state := NONE;
      engines[e].write_count := 0;
      for r : Rank do
        engines[e].members[r] := !(TOPOLOGY = 2 & e = 3 & r = 1);
      end;
      if TOPOLOGY = 2 & e = 3 then
        engines[e].member_count := 1;
      else
        engines[e].member_count := 2;
      end;
    end;
  end;
  if TOPOLOGY = 3 then
    engines[2].members[1] := false;
    engines[2].member_count := 1;
  end;
end;

-- PROPERTIES

liveness "every member finishes its chunks"
  forall w : Worker do !workers[w].active | workers[w].chunk = CHUNKS end;
