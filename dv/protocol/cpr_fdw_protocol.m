-- =============================================================================
-- cpr_fdw_protocol.m : engine commit protocol between ingress, tables and APB
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  MODULUS    : 16;
  HALF       : 8;
  FIRST      : 14;         -- the run crosses the wrap of the sequence count
  JUMP       : 1;
  BACK       : 3;          -- K
  IDLE       : 2;
  ENTRIES    : 2;          -- map entries, and antennas of the model
  SLOTS      : 2;          -- packets between lookup and their done message
  HEADERS    : 3;
  COMMANDS   : 2;
  OPERATIONS : 1;          -- table writes and reads in all
  VALUES     : OPERATIONS + 2;

type
  seq_t      : 0..MODULUS-1;
  distance_t : -HALF..HALF-1;
  copy_t     : 0..1;
  epoch_t    : 0..3;
  entry_t    : 0..ENTRIES-1;
  value_t    : 0..VALUES;    -- 0 an invalid map entry, 1 loaded, 2 written before the run
  slot_t     : 0..SLOTS-1;
  table_e    : enum { MAP, MODEL };
  commit_e   : enum { C_IDLE, C_ARMED, C_RETIRING, C_COPYING };
  op_e       : enum { OP_WRITE, OP_READ_ACTIVE, OP_READ_SHADOW };

  -- Weight path side of a packet
  packet_t : record
    valid  : boolean;
    copy   : copy_t;
    epoch  : epoch_t;
    reads  : 0..ENTRIES;
    asked  : boolean;        -- a model read message is outstanding
  end;

  lookup_message_t : record
    valid : boolean;
    seq   : seq_t;
    index : entry_t;
  end;

  read_message_t : record
    valid   : boolean;
    slot    : slot_t;
    copy    : copy_t;
    antenna : entry_t;
  end;

  done_message_t : record
    valid : boolean;
    copy  : copy_t;
  end;

  access_message_t : record
    valid : boolean;
    op    : op_e;
    table : table_e;
    index : entry_t;
    value : value_t;
  end;

  command_message_t : record
    valid  : boolean;
    seq    : seq_t;
    rebase : boolean;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  lag        : 1..2;

  -- Tables
  state      : commit_e;
  active     : copy_t;
  epoch      : epoch_t;
  h_valid    : boolean;
  h          : seq_t;
  r_valid    : boolean;
  r          : seq_t;
  b          : seq_t;
  idle       : 0..IDLE;
  flight     : array [copy_t] of 0..SLOTS + 1;
  ram        : array [table_e] of array [copy_t] of array [entry_t] of value_t;
  dirty      : array [table_e] of array [entry_t] of boolean;

  -- Channels, one message each
  lookup_channel  : lookup_message_t;
  read_channel    : read_message_t;
  done_channel    : done_message_t;
  access_channel  : access_message_t;
  command_channel : command_message_t;

  -- Environment and ghost state
  packet     : array [slot_t] of packet_t;
  headers    : 0..HEADERS;
  commands   : 0..COMMANDS;
  operations : 0..OPERATIONS;
  written    : array [table_e] of array [entry_t] of value_t;  -- last accepted write
  frozen     : array [table_e] of array [entry_t] of value_t;  -- contents of epoch E
  rebased    : boolean;    -- the pending commit was armed or replaced by a re-base
  floor_valid: boolean;    -- E came from a commit that was not a re-base
  floor      : seq_t;      -- and its boundary

-- -----------------------------------------------------------------------------
-- Sequence arithmetic and ghost contents
-- -----------------------------------------------------------------------------
function diff(a : seq_t; b : seq_t) : distance_t;
begin
  return ((a - b + MODULUS + HALF) % MODULUS) - HALF;
end;

function plus(a : seq_t; n : 0..2 * MODULUS) : seq_t;
begin
  return (a + n) % MODULUS;
end;

function expected_value(t : table_e; x : entry_t; e : epoch_t) : value_t;
begin
  if e = epoch then return frozen[t][x]; end;
  assert e = (epoch + 1) % 4 "packet of an epoch older than E still reads";
  return written[t][x];
end;

function in_flight(k : copy_t) : 0..SLOTS + 1;
var count : 0..SLOTS + 1;
begin
  count := 0;
  for s : slot_t do
    if packet[s].valid & packet[s].copy = k then count := count + 1; end;
  end;
  if done_channel.valid & done_channel.copy = k then count := count + 1; end;
  return count;
end;

-- -----------------------------------------------------------------------------
-- Ingress: one header at a time, H - 1 .. H + 1
-- -----------------------------------------------------------------------------
ruleset delta : 0..2; index : entry_t do
  rule "ingress sends a header"
    !lookup_channel.valid & headers < HEADERS & (h_valid | delta = 1) &
    exists s : slot_t do !packet[s].valid end
  ==>
  begin
    headers := headers + 1;
    lookup_channel.valid := true;
    if h_valid then
      lookup_channel.seq := plus(h, delta + MODULUS - 1);
    else
      lookup_channel.seq := FIRST;
    end;
    lookup_channel.index := index;
  end;
end;

-- -----------------------------------------------------------------------------
-- Tables: lookup
-- -----------------------------------------------------------------------------
rule "tables take a lookup"
  lookup_channel.valid
==>
var n         : seq_t;
    x         : entry_t;
    copy      : copy_t;
    e         : epoch_t;
    shadow    : boolean;
    free      : slot_t;
begin
  n := lookup_channel.seq;
  x := lookup_channel.index;
  undefine lookup_channel;
  lookup_channel.valid := false;

  if h_valid & (diff(n, h) > JUMP | diff(n, h) < -BACK) then
    return;
  end;
  idle := 0;

  if !h_valid | diff(n, h) > 0 then
    h := n;
    h_valid := true;
  end;
  if r_valid & diff(h, r) > BACK then
    r_valid := false;
    undefine r;
  end;

  if state = C_ARMED & diff(n, b) >= lag then
    state := C_RETIRING;
    r := b;
    r_valid := true;
  end;

  if r_valid & diff(n, r) < 0 then
    return;
  end;

  shadow := (state = C_ARMED | state = C_RETIRING) & diff(n, b) >= 0;
  copy := (active + (shadow ? 1 : 0)) % 2;
  e := (epoch + (shadow ? 1 : 0)) % 4;
  if !shadow & floor_valid then
    assert diff(n, floor) >= 0 "packet before the boundary weighted by the epoch of its commit";
  end;
  assert ram[MAP][copy][x] = expected_value(MAP, x, e) "map entry differs from its epoch";
  if ram[MAP][copy][x] = 0 then
    return;
  end;

  free := 0;
  for s : slot_t do
    if !packet[SLOTS - 1 - s].valid then free := SLOTS - 1 - s; end;
  end;
  flight[copy] := flight[copy] + 1;
  packet[free].valid := true;
  packet[free].copy := copy;
  packet[free].epoch := e;
  packet[free].reads := 0;
  packet[free].asked := false;
end;

-- -----------------------------------------------------------------------------
-- Weight path: model reads in antenna order, then done
-- -----------------------------------------------------------------------------
ruleset s : slot_t do
  rule "weight path asks for a model entry"
    packet[s].valid & !packet[s].asked & packet[s].reads < ENTRIES & !read_channel.valid
  ==>
  begin
    packet[s].asked := true;
    read_channel.valid := true;
    read_channel.slot := s;
    read_channel.copy := packet[s].copy;
    read_channel.antenna := packet[s].reads;
  end;

  rule "weight path ends a packet"
    packet[s].valid & packet[s].reads = ENTRIES & !done_channel.valid
  ==>
  begin
    done_channel.valid := true;
    done_channel.copy := packet[s].copy;
    undefine packet[s];
    packet[s].valid := false;
  end;
end;

rule "tables answer a model read"
  read_channel.valid
==>
var s : slot_t;
    k : copy_t;
    a : entry_t;
begin
  s := read_channel.slot;
  k := read_channel.copy;
  a := read_channel.antenna;
  assert packet[s].valid & packet[s].asked "model read the tables do not expect";
  assert k = active | state = C_ARMED | state = C_RETIRING
    "model read of the shadow copy outside a commit";
  assert ram[MODEL][k][a] = expected_value(MODEL, a, packet[s].epoch)
    "model entry differs from the epoch of the packet";
  packet[s].reads := packet[s].reads + 1;
  packet[s].asked := false;
  undefine read_channel;
  read_channel.valid := false;
end;

rule "tables take a done message"
  done_channel.valid
==>
begin
  assert flight[done_channel.copy] > 0 "done message for a copy with nothing in flight";
  flight[done_channel.copy] := flight[done_channel.copy] - 1;
  undefine done_channel;
  done_channel.valid := false;
end;

-- -----------------------------------------------------------------------------
-- Tables: idle time, retirement, swap and copy-back
-- -----------------------------------------------------------------------------
rule "idle time passes"
  flight[active] = 0 & idle < IDLE & !lookup_channel.valid
==>
begin
  idle := idle + 1;
  if idle = IDLE & state = C_ARMED & diff(b, h) <= 1 then
    state := C_RETIRING;
    r := b;
    r_valid := true;
  end;
end;

rule "tables swap"
  state = C_RETIRING & flight[active] = 0
==>
begin
  assert in_flight(active) = 0 "swap while a packet of the old epoch is in flight";
  state := C_COPYING;
  active := (active + 1) % 2;
  epoch := (epoch + 1) % 4;
  if flight[active] > 0 then idle := 0; end;
  floor_valid := !rebased;
  if rebased then undefine floor; else floor := b; end;
  for t : table_e do
    for x : entry_t do frozen[t][x] := written[t][x]; end;
  end;
end;

ruleset t : table_e; x : entry_t do
  rule "tables copy one entry back"
    state = C_COPYING & dirty[t][x]
  ==>
  var shadow : copy_t;
  begin
    shadow := (active + 1) % 2;
    for s : slot_t do
      assert !(packet[s].valid & packet[s].copy = shadow)
        "copy-back writes a copy that a packet still reads";
    end;
    ram[t][shadow][x] := ram[t][active][x];
    dirty[t][x] := false;
  end;
end;

rule "commit done"
  state = C_COPYING & forall t : table_e do forall x : entry_t do !dirty[t][x] end end
==>
begin
  for t : table_e do
    for x : entry_t do
      assert ram[t][(active + 1) % 2][x] = written[t][x] "table write lost by the copy-back";
    end;
  end;
  state := C_IDLE;
end;

-- -----------------------------------------------------------------------------
-- Control: commit commands and table operations, one APB access at a time
-- -----------------------------------------------------------------------------
ruleset offset : 0..2; rebase : boolean do
  rule "control sends a commit command"
    !command_channel.valid & !access_channel.valid & commands < COMMANDS &
    (h_valid | offset = 0)
  ==>
  begin
    commands := commands + 1;
    command_channel.valid := true;
    command_channel.rebase := rebase;
    if h_valid then command_channel.seq := plus(h, offset); else command_channel.seq := FIRST; end;
  end;
end;

rule "tables take a commit command"
  command_channel.valid
==>
var n      : seq_t;
    rebase : boolean;
begin
  n := command_channel.seq;
  rebase := command_channel.rebase | !h_valid;
  undefine command_channel;
  command_channel.valid := false;

  if state = C_RETIRING | state = C_COPYING | (state = C_ARMED & !rebase) |
     (!rebase & diff(n, h) > JUMP) then
    return;
  end;
  rebased := rebase | state = C_ARMED;
  if rebase then
    -- R is forgotten, so the boundary of the last commit no longer holds
    floor_valid := false;
    undefine floor;
    b := n;
    h := plus(n, MODULUS - 1);
    h_valid := true;
    r_valid := false;
    undefine r;
  elsif diff(n, h) > 0 then
    b := n;
  else
    b := plus(h, 1);
  end;
  state := C_ARMED;
  if idle = IDLE & flight[active] = 0 & diff(b, h) <= 1 then
    state := C_RETIRING;
    r := b;
    r_valid := true;
  end;
end;

-- Write antenna 0, or read antenna 1 from the active or the shadow copy
ruleset access : 1..3 do
  rule "control sends a table operation"
    !command_channel.valid & !access_channel.valid & operations < OPERATIONS
  ==>
  begin
    operations := operations + 1;
    access_channel.valid := true;
    access_channel.table := MODEL;
    access_channel.index := 1;
    access_channel.value := operations + 2;
    switch access
      case 1:
        access_channel.op := OP_WRITE;
        access_channel.index := 0;
      case 2:
        access_channel.op := OP_READ_ACTIVE;
      else
        access_channel.op := OP_READ_SHADOW;
    end;
    if access_channel.op != OP_WRITE then undefine access_channel.value; end;
  end;
end;

rule "tables take a table operation"
  access_channel.valid
==>
var t : table_e;
    x : entry_t;
    k : copy_t;
begin
  t := access_channel.table;
  x := access_channel.index;
  switch access_channel.op
    case OP_WRITE:
      if state = C_IDLE then
        ram[t][(active + 1) % 2][x] := access_channel.value;
        written[t][x] := access_channel.value;
        dirty[t][x] := true;
      end;
    case OP_READ_ACTIVE:
      assert ram[t][active][x] = frozen[t][x] "read of the active copy differs from epoch E";
    else
      if state = C_IDLE then
        k := (active + 1) % 2;
        assert ram[t][k][x] = written[t][x] "read of the shadow copy differs from the last write";
      end;
  end;
  undefine access_channel;
  access_channel.valid := false;
end;

-- -----------------------------------------------------------------------------
-- Start after the clear, with the shadow written before the run
-- -----------------------------------------------------------------------------
ruleset start_lag : 1..2 do
startstate "after clear"
begin
  lag := start_lag;
  state := C_IDLE;
  active := 0;
  epoch := 0;
  h_valid := false;
  undefine h;
  r_valid := false;
  undefine r;
  undefine b;
  idle := 0;
  for k : copy_t do flight[k] := 0; end;

  for t : table_e do
    for x : entry_t do
      for k : copy_t do ram[t][k][x] := 1; end;
      written[t][x] := 1;
      frozen[t][x] := 1;
      dirty[t][x] := false;
    end;
  end;
  ram[MAP][1][0] := 0;
  written[MAP][0] := 0;
  dirty[MAP][0] := true;
  ram[MODEL][1][1] := 2;
  written[MODEL][1] := 2;
  dirty[MODEL][1] := true;

  undefine lookup_channel;
  lookup_channel.valid := false;
  undefine read_channel;
  read_channel.valid := false;
  undefine done_channel;
  done_channel.valid := false;
  undefine access_channel;
  access_channel.valid := false;
  undefine command_channel;
  command_channel.valid := false;

  for s : slot_t do
    undefine packet[s];
    packet[s].valid := false;
  end;
  headers := 0;
  commands := 0;
  operations := 0;
  rebased := false;
  floor_valid := false;
  undefine floor;
end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "active copy holds epoch E"
  forall t : table_e do
    forall x : entry_t do ram[t][active][x] = frozen[t][x] end
  end;

invariant "shadow copy holds the last writes outside the copy-back"
  state != C_COPYING ->
  forall t : table_e do
    forall x : entry_t do ram[t][(active + 1) % 2][x] = written[t][x] end
  end;

invariant "in-flight counts match the packets"
  forall k : copy_t do flight[k] = in_flight(k) end;

invariant "no packet of an epoch other than E or E + 1"
  forall s : slot_t do
    !packet[s].valid |
    (packet[s].copy = active & packet[s].epoch = epoch) |
    (packet[s].copy != active & packet[s].epoch = (epoch + 1) % 4)
  end;

liveness "every commit finishes"
  state = C_IDLE;
