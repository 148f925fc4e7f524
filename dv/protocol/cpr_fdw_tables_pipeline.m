-- =============================================================================
-- cpr_fdw_tables_pipeline.m : engine tables and commit, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
-- Two map entries and two antennas, each packet reads one map entry at its
-- lookup and both antennas from its copy. Sequences run modulo 16 from 14, so
-- a run crosses the wrap.
const
  MODULUS    : 16;
  HALF       : 8;
  FIRST      : 14;
  JUMP       : 1;
  BACK       : 3;          -- K
  IDLE       : 2;
  ENTRIES    : 2;          -- map entries, and antennas of the model
  SLOTS      : 2;          -- packets between lookup and their last model read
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
  access_e   : enum { A_IDLE, A_OPERATE, A_CAPTURE, A_DONE };
  op_e       : enum { OP_WRITE, OP_READ_ACTIVE, OP_READ_SHADOW };

  -- Lookup stage registers, from the request to the response
  stage_t : record
    valid    : boolean;
    accepted : boolean;
    copy     : copy_t;
    slot     : slot_t;
  end;

  packet_t : record
    valid     : boolean;
    live      : boolean;     -- counted at its lookup and not unmapped
    responded : boolean;
    copy      : copy_t;
    epoch     : epoch_t;
    reads     : 0..ENTRIES;
  end;

  copier_t : record
    dirty         : array [entry_t] of boolean;
    pending_valid : boolean;
    pending_index : entry_t;
    write_valid   : boolean;
    write_index   : entry_t;
    write_data    : value_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  lag          : 1..2;

  -- Commit unit
  state        : commit_e;
  active       : copy_t;
  epoch        : epoch_t;
  h_valid      : boolean;
  h            : seq_t;
  r_valid      : boolean;
  r            : seq_t;
  b            : seq_t;
  idle         : 0..IDLE;
  flight       : array [copy_t] of 0..SLOTS;

  -- Stores and copy-back
  ram          : array [table_e] of array [copy_t] of array [entry_t] of value_t;
  copier       : array [table_e] of copier_t;

  -- Lookup pipeline
  decide       : stage_t;
  decide_map   : value_t;      -- map RAM output in the cycle after the read
  entry        : stage_t;

  -- APB access
  access_state : access_e;
  access_valid : boolean;
  access_op    : op_e;
  access_table : table_e;
  access_index : entry_t;
  access_value : value_t;

  -- Inputs of the next cycle
  phase        : 0..2;
  in_header    : 0..3;
  in_index     : entry_t;
  in_beat      : 0..SLOTS;
  in_command   : 0..3;
  in_rebase    : boolean;
  in_apb       : 0..3;
  in_table     : table_e;
  in_apb_index : entry_t;

  -- Environment and ghost state
  packet       : array [slot_t] of packet_t;
  headers      : 0..HEADERS;
  commands     : 0..COMMANDS;
  operations   : 0..OPERATIONS;
  written      : array [table_e] of array [entry_t] of value_t;  -- last APB write
  frozen       : array [table_e] of array [entry_t] of value_t;  -- contents of epoch E
  rebased      : boolean;    -- the pending commit was armed or replaced by a re-base
  floor_valid  : boolean;    -- E came from a commit that was not a re-base
  floor        : seq_t;      -- and its boundary

-- -----------------------------------------------------------------------------
-- Sequence arithmetic
-- -----------------------------------------------------------------------------
function diff(a : seq_t; b : seq_t) : distance_t;
begin
  return ((a - b + MODULUS + HALF) % MODULUS) - HALF;
end;

function plus(a : seq_t; n : 0..2 * MODULUS) : seq_t;
begin
  return (a + n) % MODULUS;
end;

-- Contents that a packet of epoch e must read
function expected_value(t : table_e; x : entry_t; e : epoch_t) : value_t;
begin
  if e = epoch then return frozen[t][x]; end;
  assert e = (epoch + 1) % 4 "packet of an epoch older than E still reads";
  return written[t][x];
end;

function busy() : boolean;
begin
  return state != C_IDLE;
end;

-- Packets of copy k from their lookup to their last model read, from the
-- packet records
function in_flight(k : copy_t) : 0..SLOTS;
var count : 0..SLOTS;
begin
  count := 0;
  for s : slot_t do
    if packet[s].valid & packet[s].live & packet[s].copy = k then count := count + 1; end;
  end;
  return count;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
-- The inputs of a cycle are chosen in two groups and then clocked, so that
-- each state has few rules to try.
-- header: 0 none, 1 to 3 a header at H - 1 .. H + 1 (FIRST while H is unset)
-- beat: 0 none, 1 + s a beat of the packet in slot s
-- command: 0 none, 1 and 2 a commit at N = H or H + 1, 3 a re-base at H + 2
-- access: one of the table operations below
ruleset header : 0..3; index : entry_t; beat : 0..SLOTS do
rule "packet inputs"
  phase = 0 &
  (header = 0 -> index = 0) &
  (header > 0 -> headers < HEADERS &
                 exists s : slot_t do !packet[s].valid end &
                 (h_valid | header = 2)) &
  (beat > 0 -> packet[beat - 1].valid & packet[beat - 1].responded)
==>
begin
  in_header := header;
  in_index := index;
  in_beat := beat;
  phase := 1;
end;
end;

-- Table operations: none, write antenna 0, read antenna 1 from the active or
-- the shadow copy
ruleset command : 0..3; access : 0..3 do
rule "command and table inputs"
  phase = 1 &
  (command > 0 -> commands < COMMANDS & (h_valid | command = 1) &
                  !access_valid & access = 0) &
  (access > 0 -> !access_valid) &
  (access > 0 -> operations < OPERATIONS)
==>
begin
  in_command := command;
  in_rebase := command = 3;
  in_apb := 0;
  in_table := MAP;
  in_apb_index := 0;
  switch access
    case 1: in_apb := 1; in_table := MODEL;
    case 2: in_apb := 2; in_table := MODEL; in_apb_index := 1;
    case 3: in_apb := 3; in_table := MODEL; in_apb_index := 1;
    else
  end;
  phase := 2;
end;
end;

rule "clock"
  phase = 2
==>
var
  lookup_valid   : boolean;
  n              : seq_t;
  slot           : slot_t;
  seq_error      : boolean;
  stale          : boolean;
  take_shadow    : boolean;
  lookup_copy    : copy_t;
  lookup_epoch   : epoch_t;
  counted        : boolean;
  moves          : boolean;
  h_after        : seq_t;
  h_valid_after  : boolean;
  retired_after  : distance_t;
  command_valid  : boolean;
  command_seq    : seq_t;
  far            : boolean;
  blocked        : boolean;
  accepted       : boolean;
  rebasing       : boolean;
  late           : boolean;
  armed_boundary : seq_t;
  unmapped_valid : boolean;
  unmapped_copy  : copy_t;
  idle_restart   : boolean;
  idle_hold      : boolean;
  idle_reach     : boolean;
  retire         : boolean;
  swap           : boolean;
  finish         : boolean;
  model_read     : boolean;
  model_copy     : copy_t;
  model_index    : entry_t;
  done_valid     : boolean;
  done_copy      : copy_t;
  weight_use     : array [table_e] of array [copy_t] of boolean;
  copy_read      : array [table_e] of boolean;
  copy_load      : array [table_e] of boolean;
  found_valid    : array [table_e] of boolean;
  found_index    : array [table_e] of entry_t;
  copy_idle      : boolean;
  copy_use       : boolean;
  refuse         : boolean;
  port_free      : boolean;
  issue          : boolean;
  access_done    : boolean;
  operate        : boolean;
  reading        : boolean;
  target         : copy_t;
  c              : copy_t;
  p              : slot_t;
  header         : 0..3;
  index          : entry_t;
  beat           : 0..SLOTS;
  command        : 0..3;
  rebase         : boolean;
  apb            : 0..3;
  apb_table      : table_e;
  apb_index      : entry_t;
begin
  header := in_header;
  index := in_index;
  beat := in_beat;
  command := in_command;
  rebase := in_rebase;
  apb := in_apb;
  apb_table := in_table;
  apb_index := in_apb_index;
  phase := 0;
  undefine in_header;
  undefine in_index;
  undefine in_beat;
  undefine in_command;
  undefine in_rebase;
  undefine in_apb;
  undefine in_table;
  undefine in_apb_index;

  -- Header of this cycle, looked up now
  lookup_valid := header > 0;
  n := 0;
  slot := 0;
  if lookup_valid then
    if h_valid then n := plus(h, header + MODULUS - 2); else n := FIRST; end;
    for s : slot_t do
      if !packet[SLOTS - 1 - s].valid then slot := SLOTS - 1 - s; end;
    end;
  end;

  seq_error := lookup_valid & h_valid & (diff(n, h) > JUMP | diff(n, h) < -BACK);
  stale := lookup_valid & r_valid & diff(n, r) < 0;
  take_shadow := (state = C_ARMED | state = C_RETIRING) & diff(n, b) >= 0;
  lookup_copy := (active + (take_shadow ? 1 : 0)) % 2;
  lookup_epoch := (epoch + (take_shadow ? 1 : 0)) % 4;
  counted := lookup_valid & !seq_error & !stale;

  moves := lookup_valid & !seq_error & (!h_valid | diff(n, h) > 0);
  h_valid_after := h_valid | (lookup_valid & !seq_error);
  h_after := FIRST;
  if moves then h_after := n; elsif h_valid then h_after := h; end;
  retired_after := 0;
  if r_valid then retired_after := diff(h_after, r); end;

  -- Commit command, refused on the state before the edge
  command_valid := command > 0;
  command_seq := FIRST;
  if h_valid & command_valid then command_seq := plus(h, command - 1); end;
  far := !rebase & h_valid & diff(command_seq, h) > JUMP;
  blocked := state = C_RETIRING | state = C_COPYING | (state = C_ARMED & !rebase);
  accepted := command_valid & !blocked & !far;
  rebasing := rebase | !h_valid_after;
  late := accepted & !rebasing & diff(command_seq, h_after) <= 0;
  armed_boundary := command_seq;
  if late then armed_boundary := plus(h_after, 1); end;

  -- Map entry of the lookup of the previous cycle, at the RAM output
  unmapped_valid := decide.valid & decide.accepted & decide_map = 0;
  unmapped_copy := 0;
  if decide.valid then unmapped_copy := decide.copy; end;

  -- Beat of the weight path: model read, and done on the last antenna
  model_read := false;
  done_valid := false;
  model_copy := 0;
  model_index := 0;
  done_copy := 0;
  if beat > 0 then
    p := beat - 1;
    model_read := true;
    model_copy := packet[p].copy;
    model_index := packet[p].reads;
    done_valid := packet[p].reads = ENTRIES - 1;
    done_copy := packet[p].copy;
  end;

  -- Retirement, swap and finish
  idle_restart := lookup_valid & !seq_error;
  idle_hold := flight[active] != (unmapped_valid & unmapped_copy = active ? 1 : 0);
  idle_reach := IDLE != 0 & !idle_restart & !idle_hold & idle >= IDLE - 1;
  retire := state = C_ARMED & !accepted &
            ((lookup_valid & !seq_error & diff(n, b) >= lag) |
             (idle_reach & diff(b, h) <= 1));
  swap := state = C_RETIRING & flight[active] = 0 &
          !(counted & lookup_copy = active);

  -- Weight path use of each RAM in this cycle
  for t : table_e do
    for k : copy_t do weight_use[t][k] := false; end;
  end;
  if lookup_valid then weight_use[MAP][lookup_copy] := true; end;
  if model_read then weight_use[MODEL][model_copy] := true; end;

  -- Copy-back schedulers
  copy_idle := true;
  for t : table_e do
    found_valid[t] := false;
    found_index[t] := 0;
    for x : entry_t do
      if copier[t].dirty[ENTRIES - 1 - x] then
        found_valid[t] := true;
        found_index[t] := ENTRIES - 1 - x;
      end;
    end;
    copy_read[t] := state = C_COPYING & copier[t].pending_valid & !weight_use[t][active];
    copy_load[t] := state = C_COPYING & found_valid[t] & (!copier[t].pending_valid | copy_read[t]);
    if found_valid[t] | copier[t].pending_valid | copier[t].write_valid then
      copy_idle := false;
    end;
  end;
  finish := state = C_COPYING & copy_idle;

  -- APB access of this cycle
  target := active;
  reading := false;
  issue := false;
  refuse := false;
  operate := access_state = A_OPERATE;
  if access_valid then
    if access_op != OP_READ_ACTIVE then target := (active + 1) % 2; end;
    copy_use := (copy_read[access_table] & active = target) |
                (copier[access_table].write_valid & active != target);
    port_free := !weight_use[access_table][target] & !copy_use;
    refuse := busy() & (access_op = OP_WRITE | access_op = OP_READ_SHADOW);
    reading := access_op != OP_WRITE;
    issue := !refuse & port_free & ((access_state = A_IDLE & reading) | operate);
  end;
  access_done := access_state = A_DONE | (operate & (refuse | (issue & !reading)));

  -- Checks of this edge
  if swap then
    assert in_flight(active) = 0 "swap while a packet of the old epoch is in flight";
  end;
  if state = C_RETIRING & in_flight(active) = 0 & !(counted & lookup_copy = active) then
    assert swap "swap held with no packet of epoch E in flight";
  end;

  for t : table_e do
    if copier[t].write_valid then
      c := (active + 1) % 2;
      assert !weight_use[t][c] "copy-back write loses its port";
      for s : slot_t do
        assert !(t = MODEL & packet[s].valid & packet[s].live & packet[s].copy = c &
                 packet[s].reads <= copier[t].write_index)
          "copy-back overwrites an entry a packet of the old epoch still reads";
      end;
    end;
  end;

  -- A commit applies to no packet before its boundary
  if counted & lookup_copy = active & floor_valid then
    assert diff(n, floor) >= 0 "packet before the boundary weighted by the epoch of its commit";
  end;

  if counted then
    assert ram[MAP][lookup_copy][index] = expected_value(MAP, index, lookup_epoch)
      "map read by a lookup differs from its epoch";
  end;
  if model_read then
    assert ram[MODEL][model_copy][model_index] =
           expected_value(MODEL, model_index, packet[beat - 1].epoch)
      "model read differs from the epoch of the packet";
  end;

  -- ---------------------------------------------------------------------------
  -- Edge
  -- ---------------------------------------------------------------------------

  -- RAM reads, then writes. Ranks keep a read and a write off one port.
  if lookup_valid then
    if counted then decide_map := ram[MAP][lookup_copy][index]; else decide_map := 0; end;
  end;
  if issue & reading then
    if target = active then
      assert ram[access_table][target][access_index] = frozen[access_table][access_index]
        "read of the active copy differs from epoch E";
    else
      assert ram[access_table][target][access_index] = written[access_table][access_index]
        "read of the shadow copy differs from the last write";
    end;
  end;
  -- The copy-back writes the RAM output of the read one cycle earlier
  for t : table_e do
    if copier[t].write_valid then
      ram[t][(active + 1) % 2][copier[t].write_index] := copier[t].write_data;
    end;
    if copy_read[t] then
      copier[t].write_data := ram[t][active][copier[t].pending_index];
    end;
  end;
  if issue & !reading then
    ram[access_table][target][access_index] := access_value;
    written[access_table][access_index] := access_value;
    copier[access_table].dirty[access_index] := true;
  end;

  -- Copy-back scheduler registers
  for t : table_e do
    copier[t].write_valid := copy_read[t];
    if copy_read[t] then
      copier[t].write_index := copier[t].pending_index;
    end;
    if copy_load[t] then
      copier[t].pending_valid := true;
      copier[t].pending_index := found_index[t];
      copier[t].dirty[found_index[t]] := false;
    elsif copy_read[t] then
      copier[t].pending_valid := false;
    end;
    if !copier[t].write_valid then undefine copier[t].write_data; undefine copier[t].write_index; end;
    if !copier[t].pending_valid then undefine copier[t].pending_index; end;
  end;

  -- APB access state
  switch access_state
    case A_IDLE:
      if issue & reading then access_state := A_CAPTURE;
      elsif access_valid then access_state := A_OPERATE;
      end;
    case A_OPERATE:
      if issue & reading then access_state := A_CAPTURE;
      elsif access_done then access_state := A_IDLE;
      end;
    case A_CAPTURE:
      access_state := A_DONE;
    else
      access_state := A_IDLE;
  end;
  if access_done then
    access_valid := false;
    undefine access_op;
    undefine access_index;
    undefine access_value;
    access_table := MAP;
  end;

  -- Packets in flight per copy
  for k : copy_t do
    flight[k] := flight[k] + ((counted & lookup_copy = k) ? 1 : 0)
                           - ((unmapped_valid & unmapped_copy = k) ? 1 : 0)
                           - ((done_valid & done_copy = k) ? 1 : 0);
  end;

  -- Lookup pipeline: response, entry check, decision
  if entry.valid then
    p := entry.slot;
    if entry.accepted then
      packet[p].responded := true;
    else
      undefine packet[p];
      packet[p].valid := false;
    end;
  end;
  entry := decide;
  if unmapped_valid then
    entry.accepted := false;
    packet[decide.slot].live := false;
  end;
  if !decide.valid then undefine entry; entry.valid := false; end;

  undefine decide;
  decide.valid := false;
  if lookup_valid then
    decide.valid := true;
    decide.accepted := counted;
    decide.copy := lookup_copy;
    decide.slot := slot;
    packet[slot].valid := true;
    packet[slot].live := counted;
    packet[slot].responded := false;
    packet[slot].copy := lookup_copy;
    packet[slot].epoch := lookup_epoch;
    packet[slot].reads := 0;
    headers := headers + 1;
  else
    undefine decide_map;
  end;

  -- Beat
  if beat > 0 then
    p := beat - 1;
    packet[p].reads := packet[p].reads + 1;
    if done_valid then
      undefine packet[p];
      packet[p].valid := false;
    end;
  end;

  -- Commit state
  if accepted & state = C_IDLE then
    state := C_ARMED;
    b := armed_boundary;
    rebased := rebasing;
  elsif accepted then
    b := armed_boundary;
    rebased := true;
  elsif retire then
    state := C_RETIRING;
    r := b;
  elsif swap then
    state := C_COPYING;
    active := (active + 1) % 2;
    epoch := (epoch + 1) % 4;
    for t : table_e do
      for x : entry_t do frozen[t][x] := written[t][x]; end;
    end;
    floor_valid := !rebased;
    if rebased then undefine floor; else floor := b; end;
  elsif finish then
    state := C_IDLE;
    for t : table_e do
      for x : entry_t do
        assert ram[t][(active + 1) % 2][x] = written[t][x] "table write lost by the copy-back";
      end;
    end;
  end;

  if accepted & rebasing then
    -- R is forgotten, so the boundary of the last commit no longer holds
    floor_valid := false;
    undefine floor;
    r_valid := false;
  elsif retire then
    r_valid := true;
  elsif retired_after > BACK then
    r_valid := false;
  end;
  if !r_valid then undefine r; end;

  if accepted & rebasing then
    h_valid := true;
    h := plus(command_seq, MODULUS - 1);
  elsif moves then
    h_valid := true;
    h := n;
  end;

  if idle_restart | idle_hold then
    idle := 0;
  elsif idle < IDLE then
    idle := idle + 1;
  end;

  if command_valid then commands := commands + 1; end;

  -- New APB operation, held until done
  if apb > 0 then
    operations := operations + 1;
    access_valid := true;
    access_table := apb_table;
    access_index := apb_index;
    switch apb
      case 1:
        access_op := OP_WRITE;
        access_value := operations + 2;
      case 2:
        access_op := OP_READ_ACTIVE;
      else
        access_op := OP_READ_SHADOW;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Reset, after the clear, with both copies loaded alike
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
      copier[t].dirty[x] := false;
    end;
  end;

  -- Shadow written before the run: map entry 0 cleared, antenna 1 changed
  ram[MAP][1][0] := 0;
  written[MAP][0] := 0;
  copier[MAP].dirty[0] := true;
  ram[MODEL][1][1] := 2;
  written[MODEL][1] := 2;
  copier[MODEL].dirty[1] := true;
  for t : table_e do
    copier[t].pending_valid := false;
    undefine copier[t].pending_index;
    copier[t].write_valid := false;
    undefine copier[t].write_index;
    undefine copier[t].write_data;
  end;

  undefine decide;
  decide.valid := false;
  undefine decide_map;
  undefine entry;
  entry.valid := false;

  access_state := A_IDLE;
  access_valid := false;
  undefine access_op;
  access_table := MAP;
  undefine access_index;
  undefine access_value;

  for s : slot_t do
    undefine packet[s];
    packet[s].valid := false;
  end;
  phase := 0;
  undefine in_header;
  undefine in_index;
  undefine in_beat;
  undefine in_command;
  undefine in_rebase;
  undefine in_apb;
  undefine in_table;
  undefine in_apb_index;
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

liveness "every commit finishes"
  state = C_IDLE;
