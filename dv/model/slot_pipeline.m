-- Slot tracker and accumulator pipelines on one slot, cycle by cycle

const
  PORTS : 2;          -- one member a port, rank equals port
  LINES : 2;          -- line l sits in bank l
  CHUNKS : 3;         -- rounds each member takes part in
  ALU : 5;            -- main adder stages
  SPACING : 5;        -- cycles between same-line issues
  READY_IN_FLOPS : true;  -- result-ready kept beside the valid bit, not in the slot RAM
  PIN_COPIES : true;      -- a first write into a copy that a build reads waits
  STALLS : 0;             -- backpressure cycles one build may see

type
  Port : 0..PORTS-1;
  Line : 0..LINES-1;
  Chunk : 0..CHUNKS;
  Seq : 0..CHUNKS-1;
  Copy : 0..1;
  Count : 0..PORTS;
  GroupIndex : 0..PORTS-1;
  Stage : 0..ALU+1;   -- 0 read and forward, 1 to ALU adder, ALU+1 write
  Age : 0..SPACING;

  -- What a line of a copy holds: the round and how many of its groups are in it
  Value : record
    seq : Seq;
    groups : Count;
  end;

  SlotEntry : record
    acc_present : boolean;
    acc_seq : Seq;
    acc_seen : array [Port] of boolean;
    acc_count : Count;
    acc_copy : Copy;
    acc_open : boolean;
    held_present : boolean;
    held_seq : Seq;
    held_copy : Copy;
    held_ready : boolean;
  end;

  Decision : record
    valid : boolean;
    port : Port;
    seq : Seq;
    entry : SlotEntry;  -- state read from RAM, then forwarded and updated
  end;

  Group : record
    valid : boolean;
    seq : Seq;
    copy : Copy;
    index : GroupIndex;
    first : boolean;
    completes : boolean;
    issued : array [Line] of boolean;
    written : array [Line] of boolean;
  end;

  Update : record
    valid : boolean;
    group : 0..2;
    copy : Copy;
    seq : Seq;
    first : boolean;
    index : GroupIndex;
    input : Value;
    has_input : boolean;
    output : Value;
  end;

  Build : record
    active : boolean;
    port : Port;
    seq : Seq;
    copy : Copy;
    next_line : 0..LINES;
    stalls : 0..STALLS;
  end;

var
  -- members
  chunk : array [Port] of Chunk;
  queued : array [Port] of boolean;

  -- admission queue, oldest first
  admission : array [0..PORTS-1] of record valid : boolean; port : Port; seq : Seq; end;

  -- slot tracker: read, decide, write
  slot_ram : SlotEntry;
  ready_flop : boolean;
  read_stage : Decision;
  decide_stage : Decision;
  write_stage : Decision;

  -- scheduler, oldest group first
  groups : array [0..2] of Group;
  last_issue : array [Copy] of array [Line] of Age;

  -- banks
  bank : array [Line] of array [Stage] of Update;
  lines : array [Copy] of array [Line] of Value;

  -- replay builder
  replay_wait : record valid : boolean; port : Port; seq : Seq; end;
  build : Build;

-- SLOT STATE

function Ready(e : SlotEntry) : boolean;
begin
  if READY_IN_FLOPS then return ready_flop; end;
  return e.held_ready;
end;

function GroupsOf(s : Seq) : Count;
begin
  return PORTS;
end;

-- The state a decision sees: the RAM word read two cycles earlier, or the
-- entry that the decision ahead of it is writing now.
function Forwarded(d : Decision) : SlotEntry;
begin
  if write_stage.valid then
    return write_stage.entry;
  end;
  return d.entry;
end;

procedure AddGroup(s : Seq; c : Copy; index : GroupIndex; first : boolean; completes : boolean);
var placed : boolean;
begin
  placed := false;
  for g : 0..2 do
    if !placed & !groups[g].valid then
      groups[g].valid := true;
      groups[g].seq := s;
      groups[g].copy := c;
      groups[g].index := index;
      groups[g].first := first;
      groups[g].completes := completes;
      for l : Line do
        groups[g].issued[l] := false;
        groups[g].written[l] := false;
      end;
      placed := true;
    end;
  end;
  assert placed "scheduler full";
end;

-- Decision table rows for contributions of one live job and epoch
procedure Decide(var d : Decision);
var e : SlotEntry;
var c : Copy;
begin
  e := Forwarded(d);

  -- rows 5 and 6
  if e.held_present & e.held_seq = d.seq then
    if Ready(e) & !replay_wait.valid then
      replay_wait.valid := true;
      replay_wait.port := d.port;
      replay_wait.seq := d.seq;
    end;
    d.entry := e;
    return;
  end;

  -- rows 9 and 10
  if e.acc_present & e.acc_seq = d.seq then
    if !e.acc_seen[d.port] then
      assert e.acc_open "accumulate into a closed round";
      e.acc_seen[d.port] := true;
      e.acc_count := e.acc_count + 1;
      if e.acc_count = PORTS then
        e.acc_open := false;
        e.held_present := true;
        e.held_seq := e.acc_seq;
        e.held_copy := e.acc_copy;
        e.held_ready := false;
        if READY_IN_FLOPS then ready_flop := false; end;
        AddGroup(d.seq, e.acc_copy, e.acc_count - 1, false, true);
      else
        AddGroup(d.seq, e.acc_copy, e.acc_count - 1, false, false);
      end;
    end;
    d.entry := e;
    return;
  end;

  -- row 11
  if e.acc_present & (e.acc_open | d.seq < e.acc_seq) then
    d.entry := e;
    return;
  end;

  -- row 12
  if e.held_present then c := 1 - e.held_copy; else c := 0; end;
  e.acc_present := true;
  e.acc_seq := d.seq;
  for p : Port do e.acc_seen[p] := (p = d.port); end;
  e.acc_count := 1;
  e.acc_copy := c;
  e.acc_open := true;
  AddGroup(d.seq, c, 0, true, false);
  d.entry := e;
end;

-- SCHEDULER

function Pinned(c : Copy) : boolean;
begin
  return PIN_COPIES & build.active & build.copy = c;
end;

function OlderIssuePending(g : 0..2; l : Line) : boolean;
begin
  for h : 0..2 do
    if h < g & groups[h].valid & !groups[h].issued[l] then
      return true;
    end;
  end;
  return false;
end;

procedure Issue();
var bank_busy : array [Line] of boolean;
var group_busy : boolean;
begin
  for l : Line do
    -- the builder's copy read wins the bank read port
    bank_busy[l] := build.active & build.next_line = l;
  end;
  for g : 0..2 do
    group_busy := false;
    if groups[g].valid & !(groups[g].first & Pinned(groups[g].copy)) then
      for l : Line do
        if !group_busy & !bank_busy[l] & !groups[g].issued[l] &
           !OlderIssuePending(g, l) & last_issue[groups[g].copy][l] = SPACING then
          if groups[g].first then
            assert !(build.active & build.copy = groups[g].copy)
              "first write into a copy that a build is reading";
          end;
          bank[l][0].valid := true;
          bank[l][0].group := g;
          bank[l][0].copy := groups[g].copy;
          bank[l][0].seq := groups[g].seq;
          bank[l][0].first := groups[g].first;
          bank[l][0].index := groups[g].index;
          bank[l][0].has_input := false;
          groups[g].issued[l] := true;
          last_issue[groups[g].copy][l] := 0;
          bank_busy[l] := true;
          group_busy := true;
        end;
      end;
    end;
  end;
end;

-- BANKS

procedure Bank(l : Line);
var u : Update;
var done_group : 0..2;
var round_done : boolean;
begin
  round_done := false;

  -- write
  u := bank[l][ALU+1];
  if u.valid then
    lines[u.copy][l] := u.output;
    groups[u.group].written[l] := true;
    if forall k : Line do groups[u.group].written[k] end then
      round_done := groups[u.group].completes;
      done_group := u.group;
    end;
  end;

  -- ALU output
  u := bank[l][ALU];
  if u.valid then
    assert u.has_input | u.first "adder input never arrived";
    if u.first then
      u.output.seq := u.seq;
      u.output.groups := 1;
    else
      assert u.input.seq = u.seq & u.input.groups = u.index
        "line sees its groups out of admission order";
      u.output.seq := u.seq;
      u.output.groups := u.index + 1;
    end;
    bank[l][ALU] := u;
  end;

  -- adder input: forward from the write stage, else the read value
  u := bank[l][1];
  if u.valid & !u.first then
    for s : 2..ALU do
      assert !(bank[l][s].valid & bank[l][s].copy = u.copy)
        "same-line update overtook an older one in the adder";
    end;
    if bank[l][ALU+1].valid & bank[l][ALU+1].copy = u.copy then
      u.input := bank[l][ALU+1].output;
      u.has_input := true;
    end;
    bank[l][1] := u;
  end;

  -- read: RAM, or the write in the same cycle
  u := bank[l][0];
  if u.valid & !u.first then
    if bank[l][ALU+1].valid & bank[l][ALU+1].copy = u.copy then
      u.input := bank[l][ALU+1].output;
    else
      u.input := lines[u.copy][l];
    end;
    u.has_input := !isundefined(u.input.seq);
    bank[l][0] := u;
  end;

  -- advance
  for s : 0..ALU do
    bank[l][ALU+1-s] := bank[l][ALU-s];
  end;
  undefine bank[l][0];
  bank[l][0].valid := false;
  for c : Copy do
    if last_issue[c][l] < SPACING then last_issue[c][l] := last_issue[c][l] + 1; end;
  end;

  if round_done then
    -- round done sets result-ready and sends the result to every member
    for k : Line do
      assert lines[groups[done_group].copy][k].seq = groups[done_group].seq &
             lines[groups[done_group].copy][k].groups = PORTS
        "round done before every line holds the whole round";
    end;
    if READY_IN_FLOPS then
      ready_flop := true;
    else
      slot_ram.held_ready := true;
    end;
    undefine groups[done_group];
    groups[done_group].valid := false;
  end;
end;

procedure RetireGroups();
begin
  -- keep the group list packed in admission order
  for g : 0..1 do
    if !groups[g].valid & groups[g + 1].valid then
      groups[g] := groups[g + 1];
      undefine groups[g + 1];
      groups[g + 1].valid := false;
      for l : Line do
        for s : Stage do
          if bank[l][s].valid & bank[l][s].group = g + 1 then bank[l][s].group := g; end;
        end;
      end;
    end;
  end;
  for g : 0..2 do
    if groups[g].valid & !groups[g].completes &
       forall k : Line do groups[g].written[k] end then
      undefine groups[g];
      groups[g].valid := false;
    end;
  end;
end;

-- REPLAY BUILDER

procedure Builder(stall : boolean);
begin
  if build.active & stall & build.stalls < STALLS then
    -- egress backpressure holds the build
    build.stalls := build.stalls + 1;
    return;
  end;
  if build.active then
    assert lines[build.copy][build.next_line].seq = build.seq &
           lines[build.copy][build.next_line].groups = PORTS
      "replay reads a copy that no longer holds its round";
    build.next_line := build.next_line + 1;
    if build.next_line = LINES then
      if !isundefined(chunk[build.port]) then
        if chunk[build.port] = build.seq then
          chunk[build.port] := chunk[build.port] + 1;
        end;
      end;
      undefine build;
      build.active := false;
    end;
  elsif replay_wait.valid then
    -- start check: the slot still holds the round and it is result-ready
    if slot_ram.held_present & slot_ram.held_seq = replay_wait.seq & Ready(slot_ram) then
      build.active := true;
      build.port := replay_wait.port;
      build.seq := replay_wait.seq;
      build.copy := slot_ram.held_copy;
      build.next_line := 0;
      build.stalls := 0;
    end;
    undefine replay_wait;
    replay_wait.valid := false;
  end;
end;

-- CLOCK

-- Each cycle every member may end a frame, each member may lose a new result,
-- and the replay build may be held by egress backpressure
ruleset send0 : boolean; send1 : boolean; deliver0 : boolean; deliver1 : boolean; stall : boolean do
  rule "cycle"
    exists p : Port do !isundefined(chunk[p]) end
  ==>
  var done_before : boolean;
  var send : array [Port] of boolean;
  var deliver : array [Port] of boolean;
  begin
    send[0] := send0;
    send[1] := send1;
    deliver[0] := deliver0;
    deliver[1] := deliver1;

    -- result multicast from a round done in this cycle reaches the chosen members
    done_before := READY_IN_FLOPS & ready_flop | !READY_IN_FLOPS & slot_ram.held_ready;

    -- slot tracker write
    if write_stage.valid then
      slot_ram := write_stage.entry;
    end;

    -- slot tracker decide
    if decide_stage.valid then
      Decide(decide_stage);
    end;

    -- banks, builder and scheduler
    for l : Line do Bank(l); end;
    RetireGroups();
    Builder(stall);
    Issue();

    -- multicast of a new result
    if (READY_IN_FLOPS & ready_flop | !READY_IN_FLOPS & slot_ram.held_ready) & !done_before then
      for p : Port do
        if deliver[p] & !isundefined(chunk[p]) then
          if chunk[p] = slot_ram.held_seq then
            chunk[p] := chunk[p] + 1;
          end;
        end;
      end;
    end;

    -- advance the tracker
    write_stage := decide_stage;
    decide_stage := read_stage;
    if decide_stage.valid then
      decide_stage.entry := slot_ram;
    end;
    undefine read_stage;
    read_stage.valid := false;
    if admission[0].valid then
      read_stage.valid := true;
      read_stage.port := admission[0].port;
      read_stage.seq := admission[0].seq;
      queued[admission[0].port] := false;
      admission[0] := admission[1];
      undefine admission[1];
      admission[1].valid := false;
    end;

    -- ingress: tlast in ascending port order
    for p : Port do
      if send[p] & !isundefined(chunk[p]) then
      if !queued[p] & chunk[p] < CHUNKS then
        if !admission[0].valid then
          admission[0].valid := true;
          admission[0].port := p;
          admission[0].seq := chunk[p];
        else
          admission[1].valid := true;
          admission[1].port := p;
          admission[1].seq := chunk[p];
        end;
        queued[p] := true;
      end;
      end;
    end;

    for p : Port do
      if !isundefined(chunk[p]) then
        if chunk[p] = CHUNKS & !queued[p] then undefine chunk[p]; undefine queued[p]; end;
      end;
    end;
  end;
end;

startstate
begin
  undefine admission;
  undefine slot_ram;
  undefine read_stage;
  undefine decide_stage;
  undefine write_stage;
  undefine groups;
  undefine bank;
  undefine lines;
  undefine replay_wait;
  undefine build;
  for p : Port do
    chunk[p] := 0;
    queued[p] := false;
    admission[p].valid := false;
  end;
  slot_ram.acc_present := false;
  slot_ram.held_present := false;
  slot_ram.held_ready := false;
  ready_flop := false;
  read_stage.valid := false;
  decide_stage.valid := false;
  write_stage.valid := false;
  for g : 0..2 do groups[g].valid := false; end;
  for l : Line do
    for c : Copy do last_issue[c][l] := SPACING; end;
    for s : Stage do bank[l][s].valid := false; end;
  end;
  replay_wait.valid := false;
  build.active := false;
end;

liveness "every member finishes its rounds"
  forall p : Port do isundefined(chunk[p]) end;
