-- =============================================================================
-- cpr_dd_ring.m : dedispersion bin ring, sweep and commit protocol
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  MODULUS  : 32;
  HALF     : 16;
  FIRST    : 29;         -- the run crosses the wrap of the sequence count
  RING     : 4;          -- W
  OPEN     : 2;          -- L
  KLIM     : 1;
  JUMP     : 4;          -- J
  BACK     : 3;          -- K
  QUEUE    : 2;          -- verdict queue
  HEADERS  : 7;
  COMMANDS : 2;

type
  seq_t      : 0..MODULUS-1;
  distance_t : -HALF..HALF-1;
  slot_t     : 0..RING-1;
  copy_t     : 0..1;
  epoch_t    : 0..3;
  queue_t    : 0..QUEUE;
  delta_t    : 0..5;
  slot_e     : enum { STALE, CLEAN };

  -- A slot holds the bin it was last cleared or written for
  slot_state_t : record
    bin   : seq_t;
    state : slot_e;
  end;

  packet_t : record
    seq   : seq_t;
    copy  : copy_t;
    stale   : boolean;    -- looked up before the last restart
    counted : boolean;    -- counted in flight on its copy
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  -- Tables
  h_valid       : boolean;
  h             : seq_t;
  b             : seq_t;
  busy          : boolean;
  map_pending   : boolean;
  slope_pending : boolean;
  map_epoch     : epoch_t;   -- epoch of the active map and gains
  slope_epoch   : epoch_t;   -- E, epoch of the active slopes
  flight        : array [copy_t] of 0..QUEUE + 1;
  active        : copy_t;

  -- Bins
  enable        : boolean;
  running       : boolean;
  tc            : seq_t;
  count         : array [0..OPEN-1] of 0..1;   -- open bin tc + 1 + i
  queue         : array [0..QUEUE-1] of packet_t;
  queued        : queue_t;
  cleared       : seq_t;     -- bins before it are closed and clean or passed over
  skip_request  : boolean;
  skip_floor    : seq_t;
  slot          : array [slot_t] of slot_state_t;

  -- Sweep
  next_output   : seq_t;
  pass_active   : boolean;
  pass_output   : seq_t;
  pass_read     : 0..KLIM + 1;
  pass_epoch    : epoch_t;

  -- Environment and ghost state
  headers       : 0..HEADERS;
  commands      : 0..COMMANDS;
  last_done     : seq_t;     -- last output finished or skipped
  done_valid    : boolean;
  commit_valid  : boolean;   -- b belongs to a commit whose epochs are checked
  map_new       : epoch_t;   -- epoch a bin at or after b must take
  slope_new     : epoch_t;

-- -----------------------------------------------------------------------------
-- Sequence arithmetic
-- -----------------------------------------------------------------------------
function diff(x : seq_t; y : seq_t) : distance_t;
begin
  return ((x - y + MODULUS + HALF) % MODULUS) - HALF;
end;

function plus(x : seq_t; n : 0..2 * MODULUS) : seq_t;
begin
  return (x + n) % MODULUS;
end;

function minus(x : seq_t; n : 0..MODULUS) : seq_t;
begin
  return (x + MODULUS - n) % MODULUS;
end;

function queued_on(k : copy_t) : queue_t;
var total : queue_t;
begin
  total := 0;
  for i : 0..QUEUE-1 do
    if i < queued then
      if queue[i].copy = k & queue[i].counted then total := total + 1; end;
    end;
  end;
  return total;
end;

function reader() : seq_t;
begin
  if pass_active then return pass_output; end;
  return next_output;
end;

-- Every output up to n - W is finished or skipped
function slot_free(n : seq_t) : boolean;
begin
  return diff(reader(), minus(n, RING)) > 0;
end;

-- Swaps are taken at the first edge at which their conditions hold, so no
-- other rule fires while one is ready
function map_swap_ready() : boolean;
begin
  return map_pending & running & diff(tc, minus(b, 1)) >= 0 & flight[active] = 0;
end;

function slope_swap_ready() : boolean;
begin
  return slope_pending & running & diff(next_output, b) >= 0;
end;

function swap_ready() : boolean;
begin
  return map_swap_ready() | slope_swap_ready();
end;

function due(t : seq_t) : boolean;
begin
  return running & diff(tc, t) >= KLIM & diff(cleared, plus(t, KLIM)) > 0;
end;

-- Outputs finish or are skipped exactly once, in order
procedure output_done(t : seq_t);
begin
  if done_valid then
    assert t = plus(last_done, 1) "output finished or skipped out of order";
  end;
  last_done := t;
  done_valid := true;
end;

-- -----------------------------------------------------------------------------
-- Window
-- -----------------------------------------------------------------------------
procedure close_oldest();
begin
  tc := plus(tc, 1);
  for i : 0..OPEN-2 do
    count[i] := count[i + 1];
  end;
  count[OPEN-1] := 0;
end;

procedure push_window(n : seq_t);
begin
  while diff(n, tc) > OPEN do
    close_oldest();
  end;
end;

-- -----------------------------------------------------------------------------
-- Ingress and lookup: a header at H - 1 .. H + 3, or far ahead
-- -----------------------------------------------------------------------------
-- A packet takes at least nine cycles and the walker passes over old bins in
-- fewer, so headers never run more than half the sequence space ahead of the
-- walker, which the 5-bit sequence of the model would otherwise wrap.
ruleset delta : delta_t do
  rule "header looked up"
    headers < HEADERS & queued < QUEUE & enable & (h_valid | delta = 1) & !swap_ready() &
    (!running | diff(plus(h, JUMP), cleared) < HALF - KLIM - 2)
  ==>
  var n : seq_t;
      copy : copy_t;
  begin
    headers := headers + 1;
    if !h_valid then
      n := FIRST;
    elsif delta = 5 then
      n := plus(h, JUMP + 1);
    else
      n := plus(h, delta + MODULUS - 1);
    end;

    if h_valid & (diff(n, h) > JUMP | diff(n, h) < -BACK) then
      return;
    end;
    if !h_valid | diff(n, h) > 0 then
      h := n;
      h_valid := true;
    end;

    if map_pending & diff(n, b) >= 0 then
      copy := 1 - active;
    else
      copy := active;
    end;
    queue[queued].seq := n;
    queue[queued].copy := copy;
    queue[queued].stale := false;
    queue[queued].counted := !(map_pending & running & diff(n, b) < 0 &
                               diff(tc, minus(b, 1)) >= 0);
    if queue[queued].counted then
      flight[copy] := flight[copy] + 1;
    end;
    queued := queued + 1;
  end;
end;

-- -----------------------------------------------------------------------------
-- Bins: verdicts in arrival order
-- -----------------------------------------------------------------------------
procedure pop_queue();
begin
  if queue[0].counted then
    flight[queue[0].copy] := flight[queue[0].copy] - 1;
  end;
  for i : 0..QUEUE-2 do
    queue[i] := queue[i + 1];
  end;
  undefine queue[QUEUE-1];
  queued := queued - 1;
end;

function gain_epoch(n : seq_t) : epoch_t;
begin
  if map_pending & diff(n, b) >= 0 then
    return (map_epoch + 1) % 4;
  end;
  return map_epoch;
end;

rule "bins judge a packet"
  queued > 0 & !swap_ready()
==>
var n : seq_t;
    e : epoch_t;
    k : 0..OPEN-1;
begin
  n := queue[0].seq;

  if !enable | queue[0].stale then
    pop_queue();
    return;
  end;

  if !running then
    running := true;
    tc := minus(n, 1);
    cleared := n;
    next_output := n;
    for i : 0..OPEN-1 do count[i] := 0; end;
  end;

  if diff(n, tc) <= 0 then
    pop_queue();
    return;
  end;

  push_window(n);
  k := diff(n, tc) - 1;
  if count[k] > 0 then
    pop_queue();
    return;
  end;

  -- First write of the bin: its slot must be free of older readers
  if !slot_free(n) then
    skip_request := true;
    skip_floor := plus(minus(n, RING), 1);
    return;
  end;
  slot[n % RING].bin := n;
  slot[n % RING].state := CLEAN;

  e := gain_epoch(n);
  if commit_valid then
    if diff(n, b) >= 0 then
      assert e = map_new "bin at or after B filled by the old gains";
    else
      assert e != map_new "bin before B filled by the new gains";
    end;
  end;
  count[k] := 1;
  pop_queue();

  -- EXPECT is one packet a bin
  while count[0] = 1 do
    close_oldest();
  end;
end;

-- -----------------------------------------------------------------------------
-- Bins: background walker over closed bins
-- -----------------------------------------------------------------------------
rule "walker passes a bin"
  running & diff(tc, cleared) >= 0 & !swap_ready()
==>
var keep : seq_t;
    s    : slot_t;
begin
  keep := minus(plus(tc, OPEN + 1), RING);

  -- Pass over bins whose slot can hold an open bin
  if diff(cleared, keep) < 0 then
    if diff(reader(), keep) < 0 then
      skip_request := true;
      skip_floor := keep;
      return;
    end;
    cleared := keep;
    return;
  end;

  s := cleared % RING;
  if slot[s].bin = cleared & slot[s].state = CLEAN then
    cleared := plus(cleared, 1);
    return;
  end;

  if !slot_free(cleared) then
    skip_request := true;
    skip_floor := plus(minus(cleared, RING), 1);
    return;
  end;
  assert !(slot[s].state = CLEAN & diff(slot[s].bin, cleared) > 0)
    "walker clears the slot of a newer bin";
  slot[s].bin := cleared;
  slot[s].state := CLEAN;
  cleared := plus(cleared, 1);
end;

-- -----------------------------------------------------------------------------
-- Sweep
-- -----------------------------------------------------------------------------
function slope_read_epoch(t : seq_t) : epoch_t;
begin
  if slope_pending & diff(t, b) >= 0 then
    return (slope_epoch + 1) % 4;
  end;
  return slope_epoch;
end;

rule "sweep skips to the floor"
  skip_request & diff(skip_floor, reader()) > 0 & !swap_ready()
==>
var t : seq_t;
begin
  if pass_active then
    pass_active := false;
    undefine pass_output;
    undefine pass_epoch;
    pass_read := 0;
  end;
  t := next_output;
  while diff(skip_floor, t) > 0 do
    output_done(t);
    t := plus(t, 1);
  end;
  next_output := skip_floor;
  skip_request := false;
  undefine skip_floor;
end;

rule "sweep drops a satisfied skip request"
  skip_request & diff(skip_floor, reader()) <= 0 & !swap_ready()
==>
begin
  skip_request := false;
  undefine skip_floor;
end;

rule "sweep starts a pass"
  !pass_active & due(next_output) & !swap_ready()
==>
begin
  pass_active := true;
  pass_output := next_output;
  pass_read := 0;
  pass_epoch := slope_read_epoch(next_output);
end;

rule "sweep reads a bin"
  pass_active & pass_read <= KLIM & !swap_ready()
==>
var n : seq_t;
begin
  n := plus(pass_output, pass_read);
  assert slot[n % RING].bin = n & slot[n % RING].state = CLEAN
    "sweep reads a slot that does not hold its bin";
  assert slope_read_epoch(pass_output) = pass_epoch "pass reads two slope copies";
  pass_read := pass_read + 1;
end;

rule "sweep finishes a pass"
  pass_active & pass_read = KLIM + 1 & !swap_ready()
==>
begin
  if commit_valid then
    if diff(pass_output, b) >= 0 then
      assert pass_epoch = slope_new "output at or after B swept with the old slopes";
    else
      assert pass_epoch != slope_new "output before B swept with the new slopes";
    end;
  end;
  output_done(pass_output);
  next_output := plus(pass_output, 1);
  pass_active := false;
  undefine pass_output;
  undefine pass_epoch;
  pass_read := 0;
end;

-- -----------------------------------------------------------------------------
-- Tables: commit, swaps and completion
-- -----------------------------------------------------------------------------
procedure map_swap();
begin
  active := 1 - active;
  map_epoch := (map_epoch + 1) % 4;
  map_pending := false;
end;

procedure slope_swap();
begin
  slope_epoch := (slope_epoch + 1) % 4;
  slope_pending := false;
end;

-- Once both swaps are taken every later bin and output uses the new copies,
-- and the boundary is no longer compared
procedure forget_boundary();
begin
  if !map_pending & !slope_pending then
    commit_valid := false;
  end;
end;

rule "map swap"
  map_swap_ready()
==>
begin
  map_swap();
  forget_boundary();
end;

rule "slope swap"
  slope_swap_ready()
==>
begin
  slope_swap();
  forget_boundary();
end;

ruleset offset : 0..2 do
  rule "commit command"
    commands < COMMANDS & !busy & !swap_ready()
  ==>
  begin
    commands := commands + 1;
    busy := true;
    map_pending := true;
    slope_pending := true;
    map_new := (map_epoch + 1) % 4;
    slope_new := (slope_epoch + 1) % 4;
    if !h_valid then
      b := FIRST;
      commit_valid := false;
      map_swap();
      slope_swap();
      return;
    end;
    if diff(plus(h, offset), h) > 0 then
      b := plus(h, offset);
    else
      b := plus(h, 1);
    end;
    commit_valid := true;
  end;
end;

rule "commit done"
  busy & !map_pending & !slope_pending & !swap_ready()
==>
begin
  busy := false;
end;

-- -----------------------------------------------------------------------------
-- Restart: re-base, or a disable and enable
-- -----------------------------------------------------------------------------
ruleset disable : boolean do
  rule "restart"
    true & !swap_ready()
  ==>
  begin
    running := false;
    h_valid := false;
    undefine h;
    undefine tc;
    undefine cleared;
    for i : 0..OPEN-1 do count[i] := 0; end;
    skip_request := false;
    undefine skip_floor;
    pass_active := false;
    undefine pass_output;
    undefine pass_epoch;
    pass_read := 0;
    undefine next_output;
    done_valid := false;
    undefine last_done;
    if map_pending then map_swap(); end;
    if slope_pending then slope_swap(); end;
    commit_valid := false;
    for i : 0..QUEUE-1 do
      if i < queued then queue[i].stale := true; end;
    end;
    -- The store keeps its data, but none of it belongs to the new time base
    for x : slot_t do
      slot[x].state := STALE;
    end;
    enable := !disable;
  end;
end;

rule "enable"
  !enable & !swap_ready()
==>
begin
  enable := true;
end;

-- -----------------------------------------------------------------------------
-- Start
-- -----------------------------------------------------------------------------
startstate "after reset"
begin
  h_valid := false;
  undefine h;
  undefine b;
  busy := false;
  map_pending := false;
  slope_pending := false;
  map_epoch := 0;
  slope_epoch := 0;
  flight[0] := 0;
  flight[1] := 0;
  active := 0;
  enable := true;
  running := false;
  undefine tc;
  for i : 0..OPEN-1 do count[i] := 0; end;
  undefine queue;
  queued := 0;
  undefine cleared;
  skip_request := false;
  undefine skip_floor;
  for s : slot_t do
    slot[s].bin := s;
    slot[s].state := STALE;
  end;
  undefine next_output;
  pass_active := false;
  undefine pass_output;
  pass_read := 0;
  undefine pass_epoch;
  undefine last_done;
  done_valid := false;
  commit_valid := false;
  map_new := 0;
  slope_new := 0;
  headers := 0;
  commands := 0;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
invariant "in-flight counts match the queue"
  forall k : copy_t do flight[k] = queued_on(k) end;

invariant "a pass reads only bins that are closed and clean"
  pass_active ->
    forall k : 0..KLIM do
      k < pass_read |
      (slot[plus(pass_output, k) % RING].bin = plus(pass_output, k) &
       slot[plus(pass_output, k) % RING].state = CLEAN)
    end;

liveness "every commit finishes"
  !busy;

liveness "the verdict queue drains"
  queued = 0;

liveness "every skip request is served"
  !skip_request;
