// =============================================================================
// tb_stream_model_pkg.sv : reference model of the stream rules
// =============================================================================

package tb_stream_model_pkg;
  import cpr_pkg::*;

  // ---------------------------------------------------------------------------
  // Ordered events
  // ---------------------------------------------------------------------------
  // Commits and releases are ordered by the cycle they are taken in. An arm or
  // a retire sits before the requests taken in its pulse cycle. A flush takes
  // its step two cycles after its command, where no request is taken, and an
  // arm or retire of that same cycle comes first.
  typedef enum int {
    EVENT_COMMIT,
    EVENT_RELEASE,
    EVENT_FLUSH,
    EVENT_ARM,
    EVENT_RETIRE
  } event_kind_e;

  typedef enum int {
    EXPIRY_NO,
    EXPIRY_MAYBE,
    EXPIRY_YES
  } expiry_e;

  class stream_event;
    event_kind_e    kind;
    longint         key;
    longint         cycle;
    int             port;
    int             stream;
    seq_t           seq;
    slot_t          slot;
    bit             stale;
    bit             no_slot;
    bit             done;
    commit_result_e result;
    bit             fill;
    slot_t          answer_slot;
    seq_t           answer_seq;
    route_t         answer_route;
    epoch_t         answer_epoch;
    bit             refused;
    seq_t           answer_point;
    seq_t           boundary;
    bit             rebase;
    route_t         routes[];
  endclass

  function automatic longint signed serial(input seq_t a, input seq_t b);
    return longint'(signed'(a - b));
  endfunction

  // ---------------------------------------------------------------------------
  // Model
  // ---------------------------------------------------------------------------
  class stream_model;
    int          num_streams;
    int          window;
    int          lag;
    int          timeout_ticks;
    int          prescaler;
    int          decision_slack;
    int          errors;
    string       name;

    seq_t        next_expected[];
    seq_t        force_point[];
    slot_t       held[longint];
    // Refused positions (interface specification, section 8.4). A commit
    // without a slot whose row is held at one bound of the expiry window and
    // late at the other may or may not have marked its position. Such a
    // position is kept as maybe refused until an answer tells which.
    bit          refused[longint];
    bit          refused_maybe[longint];
    bit          flush_running;
    int          flush_stream;
    seq_t        flush_point;
    seq_t        last_flush_point;

    route_t      active[];
    route_t      shadow[];
    bit          armed;
    seq_t        boundary;
    epoch_t      epoch;

    bit          rebased;
    longint      rebase_cycle;
    seq_t        rebase_g;
    longint      g_cycle[$];
    seq_t        g_value[$];
    bit          seen_valid;
    seq_t        seen_limit;
    bit          floor_valid;
    seq_t        floor_upper;

    int          count_held;
    int          count_late;
    int          count_duplicate;
    int          count_overrun;
    int          no_slot_answers;
    commit_result_e last_no_slot;
    bit          last_no_slot_marked;
    int          count_marked;
    int          count_refused_fill;
    int          count_fill[];
    int          count_real[];
    int          flush_done_expected;
    int          ambiguous_resolved;
    longint      fill_cycle[longint];
    longint      last_cycle[];

    stream_event queue[$];

    function new(int streams, int window_size);
      num_streams    = streams;
      window         = window_size;
      decision_slack = 128;
      reset();
    endfunction

    function void reset();
      next_expected = new[num_streams];
      force_point   = new[num_streams];
      active        = new[num_streams];
      shadow        = new[num_streams];
      count_fill    = new[num_streams];
      count_real    = new[num_streams];
      last_cycle    = new[num_streams];
      foreach (next_expected[k]) begin
        next_expected[k] = '0;
        force_point[k]   = '0;
        active[k]        = '0;
        shadow[k]        = '0;
        count_fill[k]    = 0;
        count_real[k]    = 0;
        last_cycle[k]    = -1;
      end
      held.delete();
      refused.delete();
      refused_maybe.delete();
      flush_running       = 0;
      flush_stream        = 0;
      flush_point         = '0;
      last_flush_point    = '0;
      armed               = 0;
      boundary            = '0;
      epoch               = '0;
      rebased             = 0;
      rebase_cycle        = 0;
      rebase_g            = '0;
      g_cycle.delete();
      g_value.delete();
      seen_valid          = 0;
      seen_limit          = '0;
      floor_valid         = 0;
      floor_upper         = '0;
      count_held          = 0;
      count_late          = 0;
      count_duplicate     = 0;
      count_overrun       = 0;
      no_slot_answers     = 0;
      last_no_slot        = COMMIT_HELD;
      last_no_slot_marked = 0;
      count_marked        = 0;
      count_refused_fill  = 0;
      flush_done_expected = 0;
      ambiguous_resolved  = 0;
      fill_cycle.delete();
      errors              = 0;
      queue.delete();
    endfunction

    function void fail(string message);
      errors++;
      $display("MODEL ERROR [%s]: %s", name, message);
    endfunction

    function longint held_key(int stream, seq_t seq);
      return (longint'(stream) << 32) | longint'(seq);
    endfunction

    // -------------------------------------------------------------------------
    // Station sequence history
    // -------------------------------------------------------------------------
    function void note_g(longint cycle, seq_t value);
      if ((g_value.size() > 0) && (serial(value, g_value[$]) < 0)) begin
        value = g_value[$];
      end
      g_cycle.push_back(cycle);
      g_value.push_back(value);
    endfunction

    function void note_rebase(longint cycle, seq_t value);
      rebased      = 1;
      rebase_cycle = cycle;
      rebase_g     = value;
      seen_valid   = 0;
      floor_valid  = 0;
      g_cycle.delete();
      g_value.delete();
      note_g(cycle, value);
    endfunction

    // G presented at or before a cycle since the last re-base. The history
    // keeps running maxima, so a binary search finds it.
    function seq_t g_before(longint cycle);
      int low;
      int high;
      int middle;
      low  = 0;
      high = g_value.size() - 1;
      while (low <= high) begin
        middle = (low + high) / 2;
        if (g_cycle[middle] <= cycle) begin
          low = middle + 1;
        end else begin
          high = middle - 1;
        end
      end
      return (low == 0) ? rebase_g : g_value[low-1];
    endfunction

    // An unheld position is expired when s + L <= G_exp. G_exp at a cycle lies
    // between G of T ticks plus the decision slack earlier and G of T ticks
    // earlier.
    function expiry_e expiry(seq_t seq, longint cycle);
      longint timeout_cycles;
      seq_t   upper;
      seq_t   lower;
      bit     lower_valid;
      seq_t   position_limit;
      if (!rebased || (cycle < rebase_cycle)) begin
        return EXPIRY_NO;
      end
      timeout_cycles = longint'(timeout_ticks) * longint'(prescaler);
      position_limit = seq + seq_t'(lag);
      if (cycle - timeout_cycles >= rebase_cycle) begin
        upper = g_before(cycle - timeout_cycles);
      end else begin
        upper = rebase_g;
      end
      if (floor_valid && (serial(floor_upper, upper) > 0)) begin
        upper = floor_upper;
      end
      lower_valid = 0;
      lower       = rebase_g;
      if (cycle - timeout_cycles - decision_slack >= rebase_cycle) begin
        lower       = g_before(cycle - timeout_cycles - decision_slack);
        lower_valid = 1;
      end else if (cycle >= rebase_cycle + 16) begin
        lower_valid = 1;
      end
      if (seen_valid && (!lower_valid || serial(seen_limit, lower) > 0)) begin
        lower       = seen_limit;
        lower_valid = 1;
      end
      if (lower_valid && serial(lower, position_limit) >= 0) begin
        return EXPIRY_YES;
      end
      if (serial(upper, position_limit) < 0) begin
        return EXPIRY_NO;
      end
      return EXPIRY_MAYBE;
    endfunction

    // G_exp never moves back, so a new timeout keeps the bounds reached
    // under the old one
    function void change_timeout(longint cycle, int ticks);
      longint timeout_cycles;
      seq_t   lower;
      timeout_cycles = longint'(timeout_ticks) * longint'(prescaler);
      if (rebased && (cycle - timeout_cycles - decision_slack >= rebase_cycle)) begin
        lower = g_before(cycle - timeout_cycles - decision_slack);
        if (!seen_valid || (serial(lower, seen_limit) > 0)) begin
          seen_limit = lower;
          seen_valid = 1;
        end
      end
      if (rebased && (cycle - timeout_cycles >= rebase_cycle)) begin
        floor_upper = g_before(cycle - timeout_cycles);
        floor_valid = 1;
      end
      timeout_ticks = ticks;
    endfunction

    // Record that G_exp reached s + L, seen from a decision of the design
    function void note_expired(seq_t seq);
      seq_t limit;
      limit = seq + seq_t'(lag);
      if (!seen_valid || serial(limit, seen_limit) > 0) begin
        seen_limit = limit;
        seen_valid = 1;
      end
      ambiguous_resolved++;
    endfunction

    // -------------------------------------------------------------------------
    // Window rules
    // -------------------------------------------------------------------------
    function bit is_held(int stream, seq_t seq);
      return held.exists(held_key(stream, seq));
    endfunction

    function bit is_refused(int stream, seq_t seq);
      return refused.exists(held_key(stream, seq));
    endfunction

    function bit is_maybe(int stream, seq_t seq);
      return refused_maybe.exists(held_key(stream, seq));
    endfunction

    // Held or refused: a packet for such a position is a duplicate, and its
    // fill is never decided. A maybe refused position counts as refused when
    // as_refused is set.
    function bit is_taken(int stream, seq_t seq, bit as_refused);
      return is_held(stream, seq) || is_refused(stream, seq) || (as_refused && is_maybe(stream, seq));
    endfunction

    function bit forced(int stream, seq_t seq);
      if (serial(seq, force_point[stream]) < 0) begin
        return 1;
      end
      if (flush_running && (flush_stream == stream) && (serial(seq, flush_point) < 0)) begin
        return 1;
      end
      return 0;
    endfunction

    function commit_result_e classify(int stream, seq_t seq, bit expired, bit as_refused = 0);
      longint signed distance;
      bit            decided;
      bit            taken;
      distance = serial(seq, next_expected[stream]);
      taken    = (distance >= 0) && (distance < window) && is_taken(stream, seq, as_refused);
      decided  = !taken && (expired || forced(stream, seq));
      if ((distance < 0) || decided) begin
        return COMMIT_LATE;
      end
      if (distance < window) begin
        return taken ? COMMIT_DUPLICATE : COMMIT_HELD;
      end
      return COMMIT_OVERRUN;
    endfunction

    // Early answer as the rules give it now: 0 pass, 1 late, 2 duplicate, 3 either
    function int early_answer(int stream, seq_t seq, longint cycle);
      expiry_e        state;
      commit_result_e without;
      commit_result_e with_expiry;
      state       = expiry(seq, cycle);
      without     = classify(stream, seq, 0);
      with_expiry = classify(stream, seq, 1);
      if (state == EXPIRY_YES) begin
        without = with_expiry;
      end else if (state == EXPIRY_NO) begin
        with_expiry = without;
      end
      if (is_maybe(stream, seq) && (classify(stream, seq, 0, 1) != without)) begin
        return 3;
      end
      if (without != with_expiry) begin
        return 3;
      end
      if (without == COMMIT_LATE) begin
        return 1;
      end
      if (without == COMMIT_DUPLICATE) begin
        return 2;
      end
      return 0;
    endfunction

    function bit attached_for(int stream, seq_t seq);
      if (armed && (serial(seq, boundary) >= 0)) begin
        return shadow[stream].attached;
      end
      return active[stream].attached;
    endfunction

    // -------------------------------------------------------------------------
    // Event queue
    // -------------------------------------------------------------------------
    function int rank(stream_event item);
      return (item.kind == EVENT_FLUSH) ? 1 : 0;
    endfunction

    function void add(stream_event item);
      int index;
      index = queue.size();
      while ((index > 0) && ((queue[index-1].key > item.key)
             || ((queue[index-1].key == item.key) && (rank(queue[index-1]) > rank(item))))) begin
        index--;
      end
      queue.insert(index, item);
    endfunction

    // Apply every answered event whose key is below the limit, in order
    function void drain(longint key_limit);
      while ((queue.size() > 0) && queue[0].done && (queue[0].key < key_limit)) begin
        apply(queue.pop_front());
      end
    endfunction

    function bit idle();
      return queue.size() == 0;
    endfunction

    function void apply(stream_event item);
      if ((item.kind == EVENT_COMMIT) || (item.kind == EVENT_RELEASE)) begin
        last_cycle[item.stream] = item.cycle;
      end
      case (item.kind)
        EVENT_COMMIT:  apply_commit(item);
        EVENT_RELEASE: apply_release(item);
        EVENT_FLUSH:   apply_flush(item);
        EVENT_ARM:     apply_arm(item);
        default:       apply_retire(item);
      endcase
    endfunction

    // A commit without a slot is classified by the same rules but holds
    // nothing. Where its row is held it marks its position refused (section
    // 8.4), and it is answered as a dropped packet, late. It counts in none
    // of the stream's counters, and its overrun moves F.
    function commit_result_e slotless_answer(commit_result_e result);
      return (result == COMMIT_HELD) ? COMMIT_LATE : result;
    endfunction

    function void apply_commit(stream_event item);
      expiry_e        state;
      commit_result_e without;
      commit_result_e with_expiry;
      commit_result_e assumed;
      commit_result_e answer_without;
      commit_result_e answer_with;
      commit_result_e answer_assumed;
      bit             maybe;
      int             stream;
      longint         key;
      stream      = item.stream;
      key         = held_key(stream, item.seq);
      state       = expiry(item.seq, item.cycle);
      without     = classify(stream, item.seq, 0);
      with_expiry = classify(stream, item.seq, 1);
      if (state == EXPIRY_YES) begin
        without = with_expiry;
      end else if (state == EXPIRY_NO) begin
        with_expiry = without;
      end
      // A maybe refused position: refused gives the duplicate row
      maybe   = is_maybe(stream, item.seq);
      assumed = maybe ? classify(stream, item.seq, 0, 1) : without;
      if (item.stale) begin
        without     = COMMIT_LATE;
        with_expiry = COMMIT_LATE;
        assumed     = COMMIT_LATE;
      end
      answer_without = without;
      answer_with    = with_expiry;
      answer_assumed = assumed;
      if (item.no_slot) begin
        answer_without = slotless_answer(without);
        answer_with    = slotless_answer(with_expiry);
        answer_assumed = slotless_answer(assumed);
      end
      if ((item.result != answer_without) && (item.result != answer_with)
          && (item.result != answer_assumed)) begin
        fail($sformatf("cycle %0d commit stream %0d seq %0h: got %s, expected %s%s%s",
                       item.cycle, stream, item.seq, item.result.name(), answer_without.name(),
                       (answer_without != answer_with) ? $sformatf(" or %s", answer_with.name())
                                                       : "",
                       (answer_assumed != answer_without)
                           ? $sformatf(" or %s", answer_assumed.name()) : ""));
        return;
      end
      // Resolve a maybe refused position from the answer
      if (maybe && (assumed != without) && (assumed != with_expiry)) begin
        if (item.result == answer_assumed) begin
          refused[key] = 1;
          refused_maybe.delete(key);
          without     = assumed;
          with_expiry = assumed;
        end else begin
          refused_maybe.delete(key);
          note_expired(item.seq);
        end
      end
      if ((without != with_expiry) && (item.result == answer_with)
          && (item.result != answer_without)) begin
        note_expired(item.seq);
      end
      if (item.no_slot) begin
        no_slot_answers++;
        last_no_slot        = item.result;
        last_no_slot_marked = 0;
        if (item.result == COMMIT_OVERRUN) begin
          force_point[stream] = item.seq + 1'b1;
        end else if ((without == COMMIT_HELD) && (with_expiry == COMMIT_HELD)) begin
          refused[key]        = 1;
          last_no_slot_marked = 1;
          count_marked++;
        end else if ((without == COMMIT_HELD) || (with_expiry == COMMIT_HELD)) begin
          // Held if the position had not expired yet, late if it had
          refused_maybe[key]  = 1;
          last_no_slot_marked = 1;
          count_marked++;
        end
        return;
      end
      case (item.result)
        COMMIT_HELD: begin
          held[key] = item.slot;
          count_held++;
        end
        COMMIT_LATE:      count_late++;
        COMMIT_DUPLICATE: count_duplicate++;
        default: begin
          force_point[stream] = item.seq + 1'b1;
          count_overrun++;
        end
      endcase
    endfunction

    function void apply_release(stream_event item);
      int      stream;
      seq_t    head;
      bit      use_shadow;
      route_t  expected_route;
      epoch_t  expected_epoch;
      expiry_e state;
      stream = item.stream;
      head   = next_expected[stream];
      if (item.answer_seq != head) begin
        fail($sformatf("cycle %0d release stream %0d: seq %0h, expected %0h", item.cycle,
                       stream, item.answer_seq, head));
      end
      if (!attached_for(stream, head)) begin
        fail($sformatf("cycle %0d release stream %0d seq %0h: stream not attached for it",
                       item.cycle, stream, head));
      end
      if (is_held(stream, head)) begin
        if (item.fill) begin
          fail($sformatf("cycle %0d release stream %0d seq %0h: fill for a held packet",
                         item.cycle, stream, head));
        end else if (item.answer_slot != held[held_key(stream, head)]) begin
          fail($sformatf("cycle %0d release stream %0d seq %0h: slot %0d, committed %0d",
                         item.cycle, stream, head, item.answer_slot,
                         held[held_key(stream, head)]));
        end
        held.delete(held_key(stream, head));
        count_real[stream]++;
      end else if (is_refused(stream, head) || is_maybe(stream, head)) begin
        // A refused head leaves at once as a fill, with no wait for T. A
        // maybe refused head is a fill either way.
        if (!item.fill) begin
          fail($sformatf("cycle %0d release stream %0d seq %0h: packet for a refused position",
                         item.cycle, stream, head));
        end
        if (is_refused(stream, head)) begin
          count_refused_fill++;
        end
        refused.delete(held_key(stream, head));
        refused_maybe.delete(held_key(stream, head));
        count_fill[stream]++;
        fill_cycle[held_key(stream, head)] = item.cycle;
      end else begin
        state = expiry(head, item.cycle);
        if (!item.fill) begin
          fail($sformatf("cycle %0d release stream %0d seq %0h: packet for an empty position",
                         item.cycle, stream, head));
        end else if (!forced(stream, head)) begin
          if (state == EXPIRY_NO) begin
            fail($sformatf("cycle %0d release stream %0d seq %0h: fill before its timeout",
                           item.cycle, stream, head));
          end else if (state == EXPIRY_MAYBE) begin
            note_expired(head);
          end
        end
        count_fill[stream]++;
        fill_cycle[held_key(stream, head)] = item.cycle;
      end
      use_shadow     = armed && (serial(head, boundary) >= 0);
      expected_route = use_shadow ? shadow[stream] : active[stream];
      expected_epoch = epoch + epoch_t'(use_shadow);
      if (item.answer_route != expected_route) begin
        fail($sformatf("cycle %0d release stream %0d seq %0h: route %h, expected %h", item.cycle,
                       stream, head, item.answer_route, expected_route));
      end
      if (item.answer_epoch != expected_epoch) begin
        fail($sformatf("cycle %0d release stream %0d seq %0h: epoch %0d, expected %0d",
                       item.cycle, stream, head, item.answer_epoch, expected_epoch));
      end
      if (int'(expected_route.port) != item.port) begin
        fail($sformatf("cycle %0d release stream %0d seq %0h taken by output %0d, routed to %0d",
                       item.cycle, stream, head, item.port, expected_route.port));
      end
      next_expected[stream] = head + 1'b1;
      if (flush_running && (flush_stream == stream)
          && (serial(next_expected[stream], flush_point) >= 0)) begin
        flush_running = 0;
        flush_done_expected++;
      end
    endfunction

    function seq_t flush_limit(int stream, bit as_refused);
      seq_t point;
      point = next_expected[stream];
      for (int offset = 0; offset < window; offset++) begin
        if (is_taken(stream, next_expected[stream] + seq_t'(offset), as_refused)) begin
          point = next_expected[stream] + seq_t'(offset) + 1'b1;
        end
      end
      if (armed && active[stream].attached && !shadow[stream].attached
          && (serial(point, boundary) < 0)) begin
        point = boundary;
      end
      return point;
    endfunction

    function void apply_flush(stream_event item);
      bit   refuse;
      int   stream;
      seq_t point;
      stream = item.stream;
      refuse = flush_running || (stream >= num_streams);
      if (!refuse) begin
        refuse = !(active[stream].attached || (armed && shadow[stream].attached));
      end
      if (item.refused != refuse) begin
        fail($sformatf("cycle %0d flush stream %0d: refused %0d, expected %0d", item.cycle,
                       stream, item.refused, refuse));
        return;
      end
      if (refuse) begin
        return;
      end
      // P counts refused positions as it counts held ones. A maybe refused
      // position is resolved by the answer.
      point = flush_limit(stream, 0);
      if (item.answer_point != point) begin
        seq_t assumed;
        assumed = flush_limit(stream, 1);
        if (item.answer_point != assumed) begin
          fail($sformatf("cycle %0d flush stream %0d: point %0h, expected %0h", item.cycle,
                         stream, item.answer_point, point));
        end
        // The top position below P is then refused
        point = item.answer_point;
        refused[held_key(stream, point - 1'b1)] = 1;
        refused_maybe.delete(held_key(stream, point - 1'b1));
      end
      last_flush_point = point;
      if (point == next_expected[stream]) begin
        flush_done_expected++;
      end else begin
        flush_running = 1;
        flush_stream  = stream;
        flush_point   = point;
      end
    endfunction

    function void apply_arm(stream_event item);
      armed    = 1;
      boundary = item.boundary;
      foreach (shadow[k]) begin
        shadow[k] = item.routes[k];
      end
      foreach (shadow[k]) begin
        if (shadow[k].attached && !active[k].attached) begin
          foreach (held[key]) begin
            if (int'(key >> 32) == k) begin
              fail($sformatf("arm at cycle %0d: stream %0d still holds %0h", item.cycle, k,
                             seq_t'(key)));
            end
          end
          foreach (refused[key]) begin
            if (int'(key >> 32) == k) begin
              fail($sformatf("arm at cycle %0d: stream %0d still has %0h refused", item.cycle, k,
                             seq_t'(key)));
            end
          end
          foreach (refused_maybe[key]) begin
            if (int'(key >> 32) == k) begin
              refused_maybe.delete(key);
            end
          end
          if (flush_running && (flush_stream == k)) begin
            fail($sformatf("arm at cycle %0d: stream %0d has a flush running", item.cycle, k));
          end
          next_expected[k] = boundary;
          force_point[k]   = boundary;
        end
      end
    endfunction

    function void apply_retire(stream_event item);
      foreach (active[k]) begin
        if (active[k].attached && (serial(next_expected[k], boundary) < 0)) begin
          fail($sformatf("retire at cycle %0d: stream %0d head %0h below boundary %0h",
                         item.cycle, k, next_expected[k], boundary));
        end
      end
      foreach (active[k]) begin
        active[k] = shadow[k];
      end
      armed = 0;
      epoch = epoch + 1'b1;
    endfunction

  endclass

endpackage
