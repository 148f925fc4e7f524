-- =============================================================================
-- cpr_stream_protocol.m : stream protocol between ingress, remap and egress
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
const
  NUM_STREAMS : 2;
  NUM_PORTS   : 2;
  WINDOW      : 2;
  MODULUS     : 32;
  HALF        : 16;
  LAG         : 2;
  JUMP        : 1;
  FIRST       : 30;   -- the run crosses the wrap of the sequence count
  RUN         : 3;
  LAST        : 0;    -- (FIRST + RUN - 1) mod MODULUS
  DISTURBANCES: 1;    -- duplicates, held-back packets, flushes and packets
                      -- refused a slot in all
  DISTURBED   : 0;    -- the one input that holds back, duplicates or is
                      -- refused a slot

type
  seq_t      : 0..MODULUS-1;
  stream_t   : 0..NUM_STREAMS-1;
  port_t     : 0..NUM_PORTS-1;
  index_t    : 0..RUN-1;
  position_t : 0..WINDOW-1;
  copy_t     : 0..1;
  offset_t   : 0..1;
  count_t    : 0..2;

  entry_t : record
    valid  : boolean;
    stream : stream_t;
    port   : port_t;
  end;

  token_e : enum { UNSENT, DELAYED, SENT_ONCE, SENT_TWICE };

  context_t : record
    live        : boolean;
    next        : seq_t;
    held        : array [position_t] of boolean;
    holder      : array [position_t] of port_t;
    refused     : array [position_t] of boolean;
    force       : seq_t;
    flushing    : boolean;
    flush_point : seq_t;
  end;

  commit_message_t : record
    valid  : boolean;
    stream : stream_t;
    seq    : seq_t;
    slot   : boolean;
  end;

  release_request_t : record
    valid  : boolean;
    stream : stream_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  table          : array [copy_t] of array [port_t] of entry_t;
  armed          : boolean;
  retired        : boolean;
  boundary       : seq_t;
  station        : seq_t;
  station_exp    : seq_t;

  context        : array [stream_t] of context_t;
  commit_channel : array [port_t] of commit_message_t;
  release_channel: array [port_t] of release_request_t;

  token          : array [port_t] of array [index_t] of token_e;
  next_index     : array [port_t] of 0..RUN;
  resolved       : array [port_t] of array [index_t] of count_t;
  disturbances   : 0..DISTURBANCES;

  looked_up      : seq_t;
  expected       : array [stream_t] of seq_t;
  started        : array [stream_t] of boolean;

-- -----------------------------------------------------------------------------
-- Sequence arithmetic
-- -----------------------------------------------------------------------------
function diff(a : seq_t; b : seq_t) : -HALF..HALF-1;
begin
  return ((a - b + MODULUS + HALF) % MODULUS) - HALF;
end;

function plus(a : seq_t; n : 0..MODULUS) : seq_t;
begin
  return (a + n) % MODULUS;
end;

function index_of(s : seq_t) : index_t;
begin
  return diff(s, FIRST);
end;

-- -----------------------------------------------------------------------------
-- Routes
-- -----------------------------------------------------------------------------
-- Copy that routes sequence s: the new table while armed for s >= B, and for
-- every sequence after retirement.
function copy_for(s : seq_t) : copy_t;
begin
  if retired then return 1; end;
  if armed & diff(s, boundary) >= 0 then return 1; end;
  return 0;
end;

-- Epoch that owns sequence s, the rule every packet must follow
function epoch_of(s : seq_t) : copy_t;
begin
  if (armed | retired) & diff(s, boundary) >= 0 then return 1; end;
  return 0;
end;

function attached_in(c : copy_t; k : stream_t) : boolean;
begin
  for source : port_t do
    if table[c][source].valid & table[c][source].stream = k then return true; end;
  end;
  return false;
end;

function port_in(c : copy_t; k : stream_t) : port_t;
begin
  for source : port_t do
    if table[c][source].valid & table[c][source].stream = k then
      return table[c][source].port;
    end;
  end;
  error "port of a detached stream";
  return 0;
end;

function active_copy() : copy_t;
begin
  if retired then return 1; end;
  return 0;
end;

-- -----------------------------------------------------------------------------
-- Window state
-- -----------------------------------------------------------------------------
function in_window(k : stream_t; s : seq_t) : boolean;
begin
  return diff(s, context[k].next) >= 0 & diff(s, context[k].next) < WINDOW;
end;

function is_held(k : stream_t; s : seq_t) : boolean;
begin
  return in_window(k, s) & context[k].held[s % WINDOW];
end;

function is_refused(k : stream_t; s : seq_t) : boolean;
begin
  return in_window(k, s) & context[k].refused[s % WINDOW];
end;

function decided(k : stream_t; s : seq_t) : boolean;
begin
  return !is_held(k, s) & !is_refused(k, s) &
         (diff(plus(s, LAG), station_exp) <= 0 |
          diff(s, context[k].force) < 0 |
          (context[k].flushing & diff(s, context[k].flush_point) < 0));
end;

function releasable(k : stream_t) : boolean;
var head : seq_t;
begin
  if !context[k].live then return false; end;
  head := context[k].next;
  return attached_in(epoch_of(head), k) &
         (is_held(k, head) | is_refused(k, head) | decided(k, head));
end;

function releasable_on(k : stream_t; p : port_t) : boolean;
begin
  return releasable(k) & port_in(epoch_of(context[k].next), k) = p;
end;

-- -----------------------------------------------------------------------------
-- Accounting
-- -----------------------------------------------------------------------------
function sent_count(source : port_t; i : index_t) : count_t;
begin
  switch token[source][i]
    case SENT_ONCE:  return 1;
    case SENT_TWICE: return 2;
    else             return 0;
  end;
end;

procedure resolve(source : port_t; s : seq_t);
var i : index_t;
begin
  i := index_of(s);
  assert resolved[source][i] < sent_count(source, i) "packet accounted twice";
  resolved[source][i] := resolved[source][i] + 1;
end;

procedure start_context(k : stream_t; s : seq_t);
begin
  context[k].live := true;
  context[k].next := s;
  for position : position_t do
    context[k].held[position] := false;
    undefine context[k].holder[position];
    context[k].refused[position] := false;
  end;
  context[k].force := s;
  context[k].flushing := false;
  undefine context[k].flush_point;
  expected[k] := s;
  started[k] := true;
end;

-- -----------------------------------------------------------------------------
-- Lookup, one header at a time
-- -----------------------------------------------------------------------------
procedure lookup(source : port_t; s : seq_t; slot : boolean);
var c : copy_t;
    k : stream_t;
begin
  if diff(s, station) > JUMP then
    resolve(source, s);
    return;
  end;
  if diff(s, station) > 0 then station := s; end;

  c := copy_for(s);
  -- Only the one arm reads the highest header looked up
  if !armed & !retired & diff(s, looked_up) > 0 then looked_up := s; end;
  if !table[c][source].valid then
    resolve(source, s);
    return;
  end;
  k := table[c][source].stream;
  assert context[k].live "lookup routed to a stream without context";

  if diff(s, context[k].next) < 0 | decided(k, s) | is_held(k, s) |
     is_refused(k, s) then
    resolve(source, s);
    return;
  end;

  assert !commit_channel[source].valid "second commit on one input";
  commit_channel[source].valid := true;
  commit_channel[source].stream := k;
  commit_channel[source].seq := s;
  commit_channel[source].slot := slot;
end;

-- -----------------------------------------------------------------------------
-- Sources
-- -----------------------------------------------------------------------------
-- A packet sent without a slot passes the early check, is refused a slot
-- and is committed without one.
procedure spend_slot(slot : boolean);
begin
  if !slot then disturbances := disturbances + 1; end;
end;

ruleset source : port_t; slot : boolean do

  rule "send next packet"
    next_index[source] < RUN & !commit_channel[source].valid &
    (slot | source = DISTURBED & disturbances < DISTURBANCES)
  ==>
  var i : index_t;
  begin
    i := next_index[source];
    token[source][i] := SENT_ONCE;
    next_index[source] := next_index[source] + 1;
    spend_slot(slot);
    lookup(source, plus(FIRST, i), slot);
  end;

  rule "hold back next packet"
    slot & source = DISTURBED & next_index[source] < RUN & disturbances < DISTURBANCES
  ==>
  begin
    disturbances := disturbances + 1;
    token[source][next_index[source]] := DELAYED;
    next_index[source] := next_index[source] + 1;
  end;

  ruleset i : index_t do
    rule "send a held-back packet"
      token[source][i] = DELAYED & !commit_channel[source].valid &
      (slot | source = DISTURBED & disturbances < DISTURBANCES)
    ==>
    begin
      token[source][i] := SENT_ONCE;
      spend_slot(slot);
      lookup(source, plus(FIRST, i), slot);
    end;

    -- A duplicate refused a slot counts once, as a duplicate
    rule "send a duplicate"
      source = DISTURBED & token[source][i] = SENT_ONCE & disturbances < DISTURBANCES &
      !commit_channel[source].valid
    ==>
    begin
      token[source][i] := SENT_TWICE;
      disturbances := disturbances + 1;
      lookup(source, plus(FIRST, i), slot);
    end;
  end;

end;

-- Headers of other boards move G without routing. They wait for the two
-- sources to finish, which still lets one source move G past the other.
rule "unrouted header moves G"
  diff(station, plus(LAST, LAG)) < 0 &
  forall source : port_t do next_index[source] = RUN end
==>
begin
  station := plus(station, 1);
end;

rule "tick moves G_exp"
  diff(station_exp, station) < 0
==>
begin
  station_exp := plus(station_exp, 1);
end;

-- -----------------------------------------------------------------------------
-- Commit of a finished packet
-- -----------------------------------------------------------------------------
ruleset source : port_t do
  rule "stream takes commit"
    commit_channel[source].valid
  ==>
  var k : stream_t;
      s : seq_t;
      d : -HALF..HALF-1;
  begin
    k := commit_channel[source].stream;
    s := commit_channel[source].seq;
    d := diff(s, context[k].next);
    assert context[k].live "commit for a stream without context";

    if d < 0 | decided(k, s) then
      resolve(source, s);
    elsif d < WINDOW & (context[k].held[s % WINDOW] | context[k].refused[s % WINDOW]) then
      resolve(source, s);
    elsif d < WINDOW & commit_channel[source].slot then
      context[k].held[s % WINDOW] := true;
      context[k].holder[s % WINDOW] := source;
    elsif d < WINDOW then
      -- Counted as no slot when dropped, so accounted here
      assert attached_in(epoch_of(s), k) "position refused for a stream not attached for it";
      context[k].refused[s % WINDOW] := true;
      resolve(source, s);
    else
      resolve(source, s);
      if diff(plus(s, 1), context[k].force) > 0 then
        context[k].force := plus(s, 1);
      end;
    end;

    undefine commit_channel[source];
    commit_channel[source].valid := false;
  end;
end;

-- -----------------------------------------------------------------------------
-- Releases
-- -----------------------------------------------------------------------------
ruleset p : port_t; k : stream_t do
  rule "output asks for a release"
    !release_channel[p].valid & releasable_on(k, p)
  ==>
  begin
    release_channel[p].valid := true;
    release_channel[p].stream := k;
  end;
end;

ruleset p : port_t do
  rule "stream answers a release and the packet leaves"
    release_channel[p].valid
  ==>
  var k        : stream_t;
      s        : seq_t;
      c        : copy_t;
      position : position_t;
      source   : port_t;
  begin
    k := release_channel[p].stream;
    s := context[k].next;
    c := epoch_of(s);
    assert releasable_on(k, p) "release request the stream does not expect";

    -- Output checks
    assert started[k] & s = expected[k] "stream output not consecutive";
    assert port_in(c, k) = p "packet left on a port of another epoch";
    expected[k] := plus(s, 1);

    position := s % WINDOW;
    if context[k].held[position] then
      source := context[k].holder[position];
      assert table[c][source].valid & table[c][source].stream = k
        "real packet routed by an epoch other than its own";
      resolve(source, s);
      context[k].held[position] := false;
      undefine context[k].holder[position];
    end;
    context[k].refused[position] := false;

    context[k].next := plus(s, 1);
    if context[k].flushing & context[k].next = context[k].flush_point then
      context[k].flushing := false;
      undefine context[k].flush_point;
    end;

    undefine release_channel[p];
    release_channel[p].valid := false;
  end;
end;

-- -----------------------------------------------------------------------------
-- Commit command, arm and retirement
-- -----------------------------------------------------------------------------
-- N = G gives a late commit at G + 1, which is also the boundary N = G + 1
-- would give, so only N = G and N = G + 2 are tried.
ruleset offset : offset_t do
  rule "commit command arms"
    !armed & !retired
  ==>
  var n : seq_t;
      any_attached : boolean;
  begin
    n := plus(station, 2 * offset);
    any_attached := false;
    for k : stream_t do
      if attached_in(0, k) then any_attached := true; end;
    end;

    if !any_attached then
      boundary := n;
      station := plus(n, MODULUS - 1);
      station_exp := station;
    else
      if diff(n, station) > 0 then
        boundary := n;
      else
        boundary := plus(station, 1);
      end;
      assert diff(boundary, looked_up) > 0 "boundary at or behind a header already looked up";
    end;
    armed := true;
    undefine looked_up;

    for k : stream_t do
      if attached_in(1, k) & !attached_in(0, k) then
        start_context(k, boundary);
      end;
    end;
  end;
end;

rule "commit retires"
  armed &
  forall k : stream_t do
    !attached_in(0, k) | diff(context[k].next, boundary) >= 0
  end
==>
begin
  armed := false;
  retired := true;
end;

-- -----------------------------------------------------------------------------
-- Flush command
-- -----------------------------------------------------------------------------
ruleset k : stream_t do
  rule "flush command"
    disturbances < DISTURBANCES
  ==>
  var point : seq_t;
      busy  : boolean;
  begin
    disturbances := disturbances + 1;
    busy := false;
    for other : stream_t do
      if context[other].flushing then busy := true; end;
    end;

    if !busy & (attached_in(active_copy(), k) | (armed & attached_in(1, k))) then
      assert context[k].live "flush of a stream without context";
      point := context[k].next;
      for step : 0..WINDOW-1 do
        if context[k].held[plus(context[k].next, step) % WINDOW] |
           context[k].refused[plus(context[k].next, step) % WINDOW] then
          point := plus(context[k].next, step + 1);
        end;
      end;
      if armed & attached_in(0, k) & !attached_in(1, k) &
         diff(boundary, point) > 0 then
        point := boundary;
      end;
      if point != context[k].next then
        context[k].flushing := true;
        context[k].flush_point := point;
      end;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Scenarios: table before and after the one commit
-- -----------------------------------------------------------------------------
procedure map(c : copy_t; source : port_t; k : stream_t; p : port_t);
begin
  table[c][source].valid := true;
  table[c][source].stream := k;
  table[c][source].port := p;
end;

-- Source i is sent on input i. The scenarios are: stream 0 moves to the
-- other port while stream 1 attaches; stream 0 detaches while stream 1 stays;
-- the two sources swap streams and ports; and a re-base from an empty table.
ruleset scenario : 0..3 do
  startstate "scenario"
  begin
    for c : copy_t do
      for source : port_t do
        undefine table[c][source];
        table[c][source].valid := false;
      end;
    end;
    switch scenario
      case 0:
        map(0, 0, 0, 0);
        map(1, 0, 0, 1);
        map(1, 1, 1, 0);
      case 1:
        map(0, 0, 0, 0);
        map(0, 1, 1, 1);
        map(1, 1, 1, 1);
      case 2:
        map(0, 0, 0, 0);
        map(0, 1, 1, 1);
        map(1, 0, 1, 0);
        map(1, 1, 0, 1);
      else
        map(1, 0, 0, 0);
        map(1, 1, 1, 1);
    end;

    armed := false;
    retired := false;
    undefine boundary;
    station := plus(FIRST, MODULUS - 1);
    station_exp := station;
    looked_up := station;
    disturbances := 0;

    for k : stream_t do
      undefine context[k];
      context[k].live := false;
      context[k].flushing := false;
      for position : position_t do
        context[k].held[position] := false;
        context[k].refused[position] := false;
      end;
      undefine expected[k];
      started[k] := false;
      if attached_in(0, k) then start_context(k, FIRST); end;
    end;

    for p : port_t do
      undefine commit_channel[p];
      commit_channel[p].valid := false;
      undefine release_channel[p];
      release_channel[p].valid := false;
      next_index[p] := 0;
      for i : index_t do
        token[p][i] := UNSENT;
        resolved[p][i] := 0;
      end;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
function quiet() : boolean;
begin
  return diff(station, plus(LAST, LAG)) >= 0 & station_exp = station &
         (forall p : port_t do !commit_channel[p].valid & !release_channel[p].valid end) &
         (forall k : stream_t do !releasable(k) end);
end;

invariant "every position of an attached stream leaves once all is due"
  quiet() ->
  forall k : stream_t do
    forall i : index_t do
      !attached_in(epoch_of(plus(FIRST, i)), k) |
      (started[k] & diff(plus(FIRST, i), expected[k]) < 0)
    end
  end;

invariant "every packet sent is accounted once all is due"
  quiet() ->
  forall p : port_t do
    forall i : index_t do
      resolved[p][i] = sent_count(p, i)
    end
  end;

invariant "held packets and refused marks belong to a live stream"
  forall k : stream_t do
    forall position : position_t do
      !(context[k].held[position] | context[k].refused[position]) | context[k].live
    end
  end;

invariant "no position both held and refused"
  forall k : stream_t do
    forall position : position_t do
      !(context[k].held[position] & context[k].refused[position])
    end
  end;

invariant "no refused mark is left once all is due"
  quiet() ->
  forall k : stream_t do
    forall position : position_t do
      !context[k].refused[position]
    end
  end;

liveness "everything due can drain"
  quiet();
