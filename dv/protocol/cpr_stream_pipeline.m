-- =============================================================================
-- cpr_stream_pipeline.m : stream update pipeline, cycle by cycle
-- =============================================================================

-- -----------------------------------------------------------------------------
-- Sizes
-- -----------------------------------------------------------------------------
-- One stream, attached in both table copies, moves from output 0 to output 1
-- at the boundary. Two inputs commit to it and both outputs release from it.
const
  WINDOW       : 2;
  LAG          : 1;
  RUN          : 4;          -- sequences 0 .. RUN-1
  BOUNDARY     : 2;
  LAST_G       : RUN - 1 + LAG;
  TOP          : RUN + 1;
  DISTURBANCES : 1;          -- held-back packets, duplicates and flushes in all
  NO_SLOT      : 1;          -- packets refused a slot in all
  MASK_CYCLES  : 2;          -- cycles the releasable entry stays low after a release
  RELEASE_WAIT : 6;          -- commit to releasable, from the pipeline budget

type
  seq_t      : 0..TOP;
  position_t : 0..WINDOW-1;
  input_t    : 0..1;
  output_t   : 0..1;
  count_t    : 0..2;

  offer_e : enum { NO_OFFER, SEND_NEXT, HOLD_BACK, SEND_HELD_BACK, SEND_DUPLICATE };

  request_t : record
    valid : boolean;
    seq   : seq_t;
    slot  : boolean;
  end;

  response_t : record
    valid  : boolean;
    output : output_t;
    fill   : boolean;
    seq    : seq_t;
    slot   : seq_t;        -- slot pointer read from the RAM, named by its packet
  end;

  slot_entry_t : record
    valid : boolean;
    seq   : seq_t;
  end;

-- -----------------------------------------------------------------------------
-- State
-- -----------------------------------------------------------------------------
var
  -- Station and commit, from remap
  station      : seq_t;
  station_exp  : seq_t;
  armed        : boolean;
  arm_request  : boolean;

  -- Stream flop context
  next         : seq_t;
  held         : array [position_t] of boolean;
  refused      : array [position_t] of boolean;
  force        : seq_t;
  flushing     : boolean;
  flush_point  : seq_t;
  flush_request: boolean;

  -- Slot pointer RAM, 1R1W
  slot_ram     : array [position_t] of slot_entry_t;

  -- Registered expiry of the head and releasable vector
  expired_reg  : boolean;
  releasable_reg : array [output_t] of boolean;
  mask_count     : 0..MASK_CYCLES;

  -- Requests into the arbiter
  commit_request  : array [input_t] of request_t;
  commit_turn     : input_t;
  release_request : array [output_t] of boolean;
  release_turn    : output_t;
  release_busy    : array [output_t] of boolean;

  -- Release response pipeline
  response_ram : response_t;
  response_out : response_t;

  -- Sources and checks
  next_offer   : 0..RUN;
  held_back    : 0..RUN;     -- RUN when none
  last_offer   : 0..RUN;     -- RUN when none
  offered      : array [0..RUN-1] of count_t;
  resolved     : array [0..RUN-1] of count_t;
  disturbances : 0..DISTURBANCES;
  refusals     : 0..NO_SLOT;
  expected     : seq_t;
  refused_wait : 0..RELEASE_WAIT + 1;  -- free arbiter cycles with a refused head

-- -----------------------------------------------------------------------------
-- Window rules on the flops of this cycle
-- -----------------------------------------------------------------------------
function in_window(s : seq_t) : boolean;
begin
  return s >= next & s < next + WINDOW;
end;

function is_held(s : seq_t) : boolean;
begin
  return in_window(s) & held[s % WINDOW];
end;

function is_refused(s : seq_t) : boolean;
begin
  return in_window(s) & refused[s % WINDOW];
end;

function decided(s : seq_t) : boolean;
begin
  return !is_held(s) & !is_refused(s) &
         (s + LAG <= station_exp | s < force | (flushing & s < flush_point));
end;

function route(s : seq_t) : output_t;
begin
  if armed & s >= BOUNDARY then return 1; end;
  return 0;
end;

function releasable_exact(p : output_t) : boolean;
begin
  return next < TOP & route(next) = p &
         (is_held(next) | is_refused(next) | decided(next));
end;

-- Same test as the releasable vector makes it, with the registered expiry
function releasable_registered(p : output_t) : boolean;
begin
  return next < TOP & route(next) = p &
         (is_held(next) | is_refused(next) |
          (expired_reg | next < force | (flushing & next < flush_point)));
end;

procedure resolve(s : seq_t);
begin
  assert s < RUN "packet outside the run";
  assert resolved[s] < offered[s] "packet accounted twice";
  resolved[s] := resolved[s] + 1;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle
-- -----------------------------------------------------------------------------
ruleset offer : offer_e; on_input : input_t; tick : boolean; other : boolean;
        flush_command : boolean; arm_command : boolean; slot : boolean do
rule "clock"
  -- Environment of this cycle
  (offer = NO_OFFER -> on_input = 0) &
  (!slot -> (offer = SEND_NEXT | offer = SEND_HELD_BACK | offer = SEND_DUPLICATE) &
            refusals < NO_SLOT) &
  (offer = SEND_NEXT -> next_offer < RUN & !commit_request[on_input].valid &
                        (armed | arm_request | next_offer < BOUNDARY)) &
  (offer = HOLD_BACK -> on_input = 0 & next_offer < RUN & held_back = RUN &
                        disturbances < DISTURBANCES &
                        (armed | arm_request | next_offer < BOUNDARY)) &
  (offer = SEND_HELD_BACK -> held_back < RUN & !commit_request[on_input].valid) &
  (offer = SEND_DUPLICATE -> last_offer < RUN & !commit_request[on_input].valid &
                             disturbances < DISTURBANCES) &
  (tick -> station_exp < station) &
  (other -> station < LAST_G & (armed | arm_request | station + 1 < BOUNDARY) &
            (offer = NO_OFFER | offer = HOLD_BACK)) &
  (flush_command -> !flush_request & disturbances < DISTURBANCES &
                    offer != HOLD_BACK & offer != SEND_DUPLICATE) &
  (arm_command -> !armed & !arm_request & station < BOUNDARY)
==>
var
  expired_next    : boolean;
  releasable_next : array [output_t] of boolean;
  released        : boolean;
  s               : seq_t;
  d               : -TOP..TOP;
  i               : input_t;
  p               : output_t;
  taken           : boolean;
  point           : seq_t;
begin
  -- Registered values, from the flops as they stand in this cycle
  expired_next := next + LAG <= station_exp;
  for o : output_t do
    releasable_next[o] := releasable_registered(o);
  end;
  released := false;

  -- Response reaches the output
  if response_out.valid then
    p := response_out.output;
    assert release_busy[p] "release response the output does not expect";
    s := response_out.seq;
    assert s = expected "stream output not consecutive";
    assert (s >= BOUNDARY) = (p = 1) "packet left on a port of another epoch";
    if !response_out.fill then
      assert response_out.slot = s "slot pointer read names another packet";
      resolve(s);
    end;
    expected := expected + 1;
    release_busy[p] := false;
  end;
  response_out := response_ram;
  undefine response_ram;
  response_ram.valid := false;

  -- Arbiter, one event per cycle
  taken := false;
  if arm_request then
    armed := true;
    arm_request := false;
    taken := true;
  end;

  if !taken & flush_request then
    flush_request := false;
    taken := true;
    if !flushing then
      point := next;
      for step : 0..WINDOW-1 do
        if held[(next + step) % WINDOW] | refused[(next + step) % WINDOW] then
          point := next + step + 1;
        end;
      end;
      if point != next then
        flushing := true;
        flush_point := point;
      end;
    end;
  end;

  for n : input_t do
    i := (commit_turn + n) % 2;
    if !taken & commit_request[i].valid then
      taken := true;
      commit_turn := (i + 1) % 2;
      s := commit_request[i].seq;
      d := s - next;
      if d < 0 | decided(s) then
        resolve(s);
      elsif d < WINDOW & (held[s % WINDOW] | refused[s % WINDOW]) then
        resolve(s);
      elsif d < WINDOW & commit_request[i].slot then
        held[s % WINDOW] := true;
        slot_ram[s % WINDOW].valid := true;
        slot_ram[s % WINDOW].seq := s;
      elsif d < WINDOW then
        refused[s % WINDOW] := true;
        resolve(s);
      else
        resolve(s);
        if s + 1 > force then force := s + 1; end;
      end;
      undefine commit_request[i];
      commit_request[i].valid := false;
    end;
  end;

  for n : output_t do
    p := (release_turn + n) % 2;
    if !taken & release_request[p] then
      taken := true;
      release_turn := (p + 1) % 2;
      release_request[p] := false;
      assert releasable_exact(p) "release request the stream does not expect";
      response_ram.valid := true;
      response_ram.output := p;
      response_ram.seq := next;
      response_ram.fill := !held[next % WINDOW];
      if held[next % WINDOW] then
        assert slot_ram[next % WINDOW].valid "slot pointer read before written";
        response_ram.slot := slot_ram[next % WINDOW].seq;
        held[next % WINDOW] := false;
      end;
      refused[next % WINDOW] := false;
      next := next + 1;
      if flushing & next = flush_point then
        flushing := false;
        undefine flush_point;
      end;
      released := true;
    end;
  end;

  -- A refused head waits for the pipeline and the arbiter, never for a tick
  if released | next >= TOP | !is_refused(next) then
    refused_wait := 0;
  elsif !taken then
    refused_wait := refused_wait + 1;
    assert refused_wait <= RELEASE_WAIT "refused head waits beyond the pipeline";
  end;

  -- Registers. The expiry flag still describes the old head in the cycle
  -- after a release, so the releasable entry stays low for MASK_CYCLES.
  expired_reg := expired_next;
  for o : output_t do
    releasable_reg[o] := releasable_next[o] & !released & mask_count = 0;
  end;
  if released then
    mask_count := MASK_CYCLES - 1;
  elsif mask_count > 0 then
    mask_count := mask_count - 1;
  end;

  -- Outputs ask from the registered vector, one request outstanding each
  for o : output_t do
    if !release_busy[o] & !release_request[o] & releasable_reg[o] then
      release_request[o] := true;
      release_busy[o] := true;
    end;
  end;

  -- Environment
  switch offer
    case SEND_NEXT:
      s := next_offer;
      next_offer := next_offer + 1;
      last_offer := s;
      offered[s] := offered[s] + 1;
      commit_request[on_input].valid := true;
      commit_request[on_input].seq := s;
      commit_request[on_input].slot := slot;
      if s > station then station := s; end;
    case HOLD_BACK:
      held_back := next_offer;
      next_offer := next_offer + 1;
      disturbances := disturbances + 1;
    case SEND_HELD_BACK:
      s := held_back;
      held_back := RUN;
      offered[s] := offered[s] + 1;
      commit_request[on_input].valid := true;
      commit_request[on_input].seq := s;
      commit_request[on_input].slot := slot;
      if s > station then station := s; end;
    case SEND_DUPLICATE:
      s := last_offer;
      offered[s] := offered[s] + 1;
      disturbances := disturbances + 1;
      commit_request[on_input].valid := true;
      commit_request[on_input].seq := s;
      commit_request[on_input].slot := slot;
    else
  end;
  if !slot then refusals := refusals + 1; end;
  if tick then station_exp := station_exp + 1; end;
  if other then station := station + 1; end;
  if flush_command then
    flush_request := true;
    disturbances := disturbances + 1;
  end;
  if arm_command then arm_request := true; end;
end;
end;

-- -----------------------------------------------------------------------------
-- Reset
-- -----------------------------------------------------------------------------
startstate "reset"
begin
  station := 0;
  station_exp := 0;
  armed := false;
  arm_request := false;

  next := 0;
  for position : position_t do
    held[position] := false;
    refused[position] := false;
    undefine slot_ram[position];
    slot_ram[position].valid := false;
  end;
  force := 0;
  flushing := false;
  undefine flush_point;
  flush_request := false;

  expired_reg := false;
  mask_count := 0;
  for o : output_t do
    releasable_reg[o] := false;
    release_request[o] := false;
    release_busy[o] := false;
  end;
  for i : input_t do
    undefine commit_request[i];
    commit_request[i].valid := false;
  end;
  commit_turn := 0;
  release_turn := 0;
  undefine response_ram;
  response_ram.valid := false;
  undefine response_out;
  response_out.valid := false;

  next_offer := 0;
  held_back := RUN;
  last_offer := RUN;
  for s : 0..RUN-1 do
    offered[s] := 0;
    resolved[s] := 0;
  end;
  disturbances := 0;
  refusals := 0;
  expected := 0;
  refused_wait := 0;
end;

-- -----------------------------------------------------------------------------
-- Properties
-- -----------------------------------------------------------------------------
function quiet() : boolean;
begin
  return station = LAST_G & station_exp = station & next_offer = RUN &
         held_back = RUN & !flush_request & !arm_request &
         (forall i : input_t do !commit_request[i].valid end) &
         (forall o : output_t do !release_busy[o] & !releasable_exact(o) end) &
         !response_ram.valid & !response_out.valid;
end;

invariant "every position leaves once all is due"
  quiet() -> expected >= RUN;

invariant "every packet offered is accounted once all is due"
  quiet() -> forall s : 0..RUN-1 do resolved[s] = offered[s] end;

invariant "no position both held and refused"
  forall position : position_t do !(held[position] & refused[position]) end;

invariant "no refused mark is left once all is due"
  quiet() -> forall position : position_t do !refused[position] end;

invariant "releasable on at most one output"
  !(releasable_reg[0] & releasable_reg[1]);

invariant "at most one release of the stream in flight"
  (response_ram.valid -> !response_out.valid | response_out.seq < response_ram.seq);

liveness "everything due can drain"
  quiet();
