-- =============================================================================
-- pmt_rob_protocol.m : reorder window protocol across beams
-- =============================================================================

const
  NUM_BEAMS : 3;
  SEQ_MOD   : 16;
  WINDOW    : 2;
  BLOCK     : 2;
  MAX_JUMP  : 3;
  QUORUM    : 2;
  BUFFERS   : 2;
  MAX_LAG   : 1;
  MARKS     : 2;
  OFFSET_MIN : -1;
  OFFSET_MAX : 3;

type
  int_t    : -64..64;
  beam_t   : scalarset(NUM_BEAMS);
  seq_t    : 0..SEQ_MOD-1;
  slot_t   : 0..WINDOW-1;
  buffer_t : 0..BUFFERS-1;
  queue_t  : 0..BUFFERS-1;
  count_t  : 0..BUFFERS;
  mark_t   : 0..MARKS-1;
  marks_t  : 0..MARKS;
  mode_t   : enum {LIVE, LOST, REJOIN};

  entry_t : record
    has_buffer : boolean;
    buffer     : buffer_t;
  end;

  token_t : record
    beam   : beam_t;
    seq    : seq_t;
    buffer : buffer_t;
    epoch  : boolean;
  end;

  beam_state_t : record
    head          : seq_t;
    emit          : seq_t;
    reach         : seq_t;
    outside_valid : boolean;
    outside_seq   : seq_t;
    outside_kept  : boolean;
    mode          : mode_t;
    rejoin_seq    : seq_t;
    recent        : boolean;
    marks         : marks_t;
    mark_seq      : array [mark_t] of seq_t;
    jump_pending  : boolean;
    jump_from     : seq_t;
    jump_to       : seq_t;
    jump_epoch    : boolean;
    parity        : boolean;
    emit_parity   : boolean;
    queued        : count_t;
    noted         : count_t;
    table         : array [slot_t] of entry_t;
  end;

  consumer_t : record
    started : boolean;
    jumped  : boolean;
    epoch   : boolean;
    next    : seq_t;
    owed    : array [seq_t] of boolean;
  end;

var
  synced    : boolean;
  outage    : boolean;
  time_base : seq_t;
  beams     : array [beam_t] of beam_state_t;
  queue     : array [queue_t] of token_t;
  queue_len : count_t;
  held      : array [buffer_t] of boolean;
  queued    : array [buffer_t] of boolean;
  at_nrm    : array [buffer_t] of boolean;
  noted     : array [buffer_t] of boolean;
  noted_behind : count_t;
  repairing : boolean;
  content   : array [buffer_t] of token_t;
  consumer  : array [beam_t] of consumer_t;
  faults    : 0..1;

-- -----------------------------------------------------------------------------
-- Serial arithmetic
-- -----------------------------------------------------------------------------
function wrap(value : int_t) : seq_t;
begin
  return (value % SEQ_MOD + SEQ_MOD) % SEQ_MOD;
end;

function sdiff(a : seq_t; b : seq_t) : int_t;
begin
  return ((a - b + SEQ_MOD + SEQ_MOD / 2) % SEQ_MOD) - SEQ_MOD / 2;
end;

function block_ceiling(value : seq_t) : seq_t;
begin
  return wrap(value + (BLOCK - value % BLOCK) % BLOCK);
end;

-- -----------------------------------------------------------------------------
-- Slot vacating and the data queue
-- -----------------------------------------------------------------------------
procedure vacate_head(b : beam_t);
var slot : slot_t;
begin
  slot := beams[b].head % WINDOW;
  if beams[b].table[slot].has_buffer then
    if queue_len = BUFFERS then
      error "data queue overflow";
    end;
    queue[queue_len].beam   := b;
    queue[queue_len].seq    := beams[b].head;
    queue[queue_len].buffer := beams[b].table[slot].buffer;
    queue[queue_len].epoch  := beams[b].parity;
    queued[beams[b].table[slot].buffer] := true;
    queue_len := queue_len + 1;
    beams[b].queued := beams[b].queued + 1;
    beams[b].table[slot].has_buffer := false;
    undefine beams[b].table[slot].buffer;
  end;
  beams[b].head := wrap(beams[b].head + 1);
  if sdiff(wrap(beams[b].head - 1), beams[b].reach) > 0 then
    beams[b].reach := wrap(beams[b].head - 1);
  end;
  if beams[b].mode = REJOIN then
    if sdiff(beams[b].head, beams[b].rejoin_seq) > 0 then
      beams[b].mode   := LIVE;
      beams[b].recent := false;
      undefine beams[b].rejoin_seq;
    end;
  end;
end;

-- An entry leaving the queue is taken off the note of an earlier loss
procedure pop_queue();
begin
  if noted_behind > 0 then
    noted_behind := noted_behind - 1;
    beams[queue[0].beam].noted := beams[queue[0].beam].noted - 1;
  end;
  for i : queue_t do
    if i + 1 < queue_len then
      queue[i] := queue[i + 1];
    end;
  end;
  queue_len := queue_len - 1;
  undefine queue[queue_len];
end;

procedure advance_head(b : beam_t; target : seq_t);
begin
  while sdiff(target, beams[b].head) > 0 do
    vacate_head(b);
  end;
end;

function complete_head(b : beam_t) : boolean;
begin
  return beams[b].table[beams[b].head % WINDOW].has_buffer;
end;

-- -----------------------------------------------------------------------------
-- Epoch marks
-- -----------------------------------------------------------------------------
function take_epoch(b : beam_t; s : seq_t) : boolean;
begin
  return beams[b].jump_epoch
         | exists i : mark_t do i < beams[b].marks & beams[b].mark_seq[i] = s end;
end;

function mark_free(b : beam_t) : boolean;
begin
  return beams[b].marks < MARKS & !beams[b].jump_pending;
end;

procedure add_mark(b : beam_t; s : seq_t);
begin
  beams[b].mark_seq[beams[b].marks] := s;
  beams[b].marks := beams[b].marks + 1;
end;

-- Marks stay packed in the order they were taken
procedure free_marks(b : beam_t; s : seq_t; from_on : boolean);
var remaining : marks_t; drop : boolean;
begin
  remaining := 0;
  for i : mark_t do
    if i < beams[b].marks then
      if from_on then
        drop := sdiff(beams[b].mark_seq[i], s) >= 0;
      else
        drop := beams[b].mark_seq[i] = s;
      end;
      if !drop then
        beams[b].mark_seq[remaining] := beams[b].mark_seq[i];
        remaining := remaining + 1;
      end;
    end;
  end;
  for i : mark_t do
    if i >= remaining then
      undefine beams[b].mark_seq[i];
    end;
  end;
  beams[b].marks := remaining;
end;

procedure use_epoch(b : beam_t; s : seq_t);
begin
  beams[b].jump_epoch := false;
  free_marks(b, s, false);
end;

-- -----------------------------------------------------------------------------
-- Stream resynchronization
-- -----------------------------------------------------------------------------
procedure resync(start : seq_t);
begin
  for c : beam_t do
    if synced then
      beams[c].jump_pending := true;
      beams[c].jump_from    := wrap(beams[c].head + WINDOW);
      beams[c].jump_to      := start;
      advance_head(c, wrap(beams[c].head + WINDOW));
      free_marks(c, beams[c].jump_from, true);
      for s : seq_t do
        if consumer[c].owed[s] & sdiff(s, beams[c].jump_from) >= 0 then
          consumer[c].owed[s] := false;
        end;
      end;
      beams[c].parity := !beams[c].parity;
    else
      beams[c].emit := start;
      add_mark(c, start);
    end;
    beams[c].head          := start;
    beams[c].reach         := wrap(start - 1);
    beams[c].outside_valid := false;
    beams[c].outside_kept  := false;
    undefine beams[c].outside_seq;
    beams[c].mode          := LIVE;
    beams[c].recent        := false;
    undefine beams[c].rejoin_seq;
  end;
  synced    := true;
  outage    := false;
  time_base := wrap(start - 1);
end;

function jump_in_progress() : boolean;
begin
  for c : beam_t do
    if beams[c].jump_pending then
      return true;
    end;
  end;
  return false;
end;

-- A rejoining beam returns while it has had an accepted packet recently
function returning(c : beam_t) : boolean;
begin
  if beams[c].mode = REJOIN then
    return beams[c].recent;
  end;
  return false;
end;

function all_lost() : boolean;
begin
  for c : beam_t do
    if beams[c].mode = LIVE then
      return false;
    end;
  end;
  return true;
end;

-- Members: the live beams, or the returning beams while every beam is lost
function member(c : beam_t) : boolean;
begin
  if all_lost() then
    return returning(c);
  end;
  return beams[c].mode = LIVE;
end;

function members() : int_t;
var n : int_t;
begin
  n := 0;
  for c : beam_t do
    if member(c) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Quorum in force: the quorum limited to the members, and at least one
function quorum_in_force() : int_t;
var n : int_t;
begin
  n := members();
  if n = 0 then
    return 1;
  elsif n < QUORUM then
    return n;
  end;
  return QUORUM;
end;

-- Counting beams: the members, or every beam while there are none
function counting(c : beam_t) : boolean;
begin
  return member(c) | members() = 0;
end;

-- Carrying beams: the live and the returning beams
function carrying() : int_t;
var n : int_t;
begin
  n := 0;
  for c : beam_t do
    if beams[c].mode = LIVE | returning(c) then
      n := n + 1;
    end;
  end;
  return n;
end;

-- Second group: the lost beams that are not returning
function second(c : beam_t) : boolean;
begin
  return beams[c].mode != LIVE & !returning(c);
end;

-- Provisional rules: an outage not yet ended and fewer than the quorum
-- carrying the time base
function provisional() : boolean;
begin
  return synced & outage & carrying() < QUORUM;
end;

-- Resynchronization group of the packet's beam: the counting beams, or the
-- second group under the provisional rules
function in_group(b : beam_t; c : beam_t) : boolean;
begin
  if provisional() & second(b) then
    return second(c);
  end;
  return counting(c);
end;

function group_quorum(b : beam_t) : int_t;
begin
  if provisional() & second(b) then
    return carrying() + 1;
  end;
  return quorum_in_force();
end;

procedure record_outside(b : beam_t; q : seq_t);
var consistent : 0..NUM_BEAMS; newest : int_t; offset : int_t; needed : int_t;
    by_group : boolean; kept : boolean;
begin
  needed   := group_quorum(b);
  by_group := false;
  if provisional() & second(b) & carrying() > 0 then
    by_group := sdiff(q, time_base) <= MAX_JUMP & sdiff(q, time_base) >= -MAX_JUMP;
  end;
  consistent := 0;
  newest     := 0;
  kept       := false;
  if in_group(b, b) then
    for c : beam_t do
      if c = b | (beams[c].outside_valid & in_group(b, c)) then
        if c = b then
          offset := 0;
        else
          offset := sdiff(beams[c].outside_seq, q);
        end;
        if offset <= MAX_JUMP & offset >= -MAX_JUMP then
          consistent := consistent + 1;
          kept       := kept | (c != b & beams[c].outside_kept);
          if offset > newest then
            newest := offset;
          end;
        end;
      end;
    end;
  end;
  beams[b].outside_valid := true;
  beams[b].outside_kept  := false;
  beams[b].outside_seq   := q;
  if consistent >= needed & !jump_in_progress() then
    cover "the second group resynchronizes the stream within max_jump of T" by_group;
    cover "a record kept over a step of T completes a resynchronization" by_group & kept;
    cover "a record more than a window after T completes a resynchronization"
      by_group & sdiff(q, time_base) > WINDOW;
    cover "the second group resynchronizes after a beam is live again" by_group & !all_lost();
    resync(block_ceiling(wrap(q + newest)));
  end;
end;

-- -----------------------------------------------------------------------------
-- Packet classification, in order of precedence
-- -----------------------------------------------------------------------------
-- After an outage of every beam, the packet lies more than a window ahead of
-- every other returning beam
function ahead_of_returning(b : beam_t; q : seq_t) : boolean;
var others : boolean;
begin
  if !all_lost() then
    return false;
  end;
  others := false;
  for r : beam_t do
    if r != b & returning(r) then
      if sdiff(q, beams[r].reach) <= WINDOW then
        return false;
      end;
      others := true;
    end;
  end;
  return others;
end;

procedure accept_packet(b : beam_t; q : seq_t);
var d : int_t; count : 0..NUM_BEAMS; slot : slot_t; found : boolean; in_force : int_t;
    ahead : boolean; previous_base : seq_t; provisional_base : boolean;
    own_group : boolean; counts : array [beam_t] of boolean;
begin
  in_force         := quorum_in_force();
  provisional_base := provisional();
  own_group        := provisional_base & second(b);

  -- The outage ends with the quorum carrying T. While every beam is lost it
  -- is set again in the same cycle, so it is kept.
  if carrying() >= QUORUM & !all_lost() then
    outage := false;
  end;

  if !synced then
    record_outside(b, q);
    return;
  end;
  d := sdiff(q, time_base);
  if d > MAX_JUMP | d < -MAX_JUMP then
    record_outside(b, q);
    return;
  end;
  if own_group & (sdiff(q, beams[b].head) < 0 | (d > WINDOW & carrying() > 0)) then
    record_outside(b, q);
    return;
  end;

  -- Time base by quorum
  for c : beam_t do
    counts[c] := counting(c);
  end;
  ahead         := ahead_of_returning(b, q);
  previous_base := time_base;
  if sdiff(q, beams[b].reach) > 0 then
    beams[b].reach := q;
  end;
  found := false;
  for back : 0..WINDOW do
    if !found & back < d then
      count := 0;
      for c : beam_t do
        if counts[c] & sdiff(beams[c].reach, wrap(q - back)) >= 0 then
          count := count + 1;
        end;
      end;
      if count >= in_force then
        found := true;
        time_base := wrap(q - back);
        for c : beam_t do
          if !provisional_base | counts[c] then
            beams[c].outside_valid := false;
            beams[c].outside_kept  := false;
            undefine beams[c].outside_seq;
          elsif beams[c].outside_valid then
            beams[c].outside_kept := true;
          end;
        end;
      end;
    end;
  end;
  if ahead & time_base != previous_base then
    error "beam ahead of the returning beams moved the time base";
  end;

  if sdiff(q, time_base) > WINDOW then
    return;
  end;
  if sdiff(q, beams[b].head) < 0 then
    if own_group then
      error "packet of the second group dropped as late";
    end;
    return;
  end;

  -- Slide, then rejoin, duplicate, write or overrun
  if sdiff(q, beams[b].head) >= WINDOW then
    advance_head(b, wrap(q - WINDOW + 1));
  end;

  -- A lost beam with no free mark stays lost
  if beams[b].mode = LOST then
    if !mark_free(b) then
      return;
    end;
    beams[b].mode       := REJOIN;
    beams[b].rejoin_seq := block_ceiling(q);
    add_mark(b, block_ceiling(q));
    consumer[b].owed[block_ceiling(q)] := true;
  end;
  if beams[b].mode = REJOIN then
    beams[b].recent := true;
    if sdiff(q, beams[b].rejoin_seq) < 0 then
      return;
    end;
    beams[b].mode   := LIVE;
    beams[b].recent := false;
    undefine beams[b].rejoin_seq;
  end;

  slot := q % WINDOW;
  if beams[b].table[slot].has_buffer then
    return;
  end;
  found := false;
  for f : buffer_t do
    if !found & !held[f] then
      found := true;
      held[f] := true;
      content[f].beam   := b;
      content[f].seq    := q;
      content[f].buffer := f;
      content[f].epoch  := beams[b].parity;
      beams[b].table[slot].has_buffer := true;
      beams[b].table[slot].buffer     := f;
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Rule guards
-- -----------------------------------------------------------------------------
function behind(b : beam_t) : boolean;
begin
  return synced & sdiff(time_base, beams[b].head) >= WINDOW;
end;

function flagged_ready(b : beam_t) : boolean;
begin
  if beams[b].emit = beams[b].head & !beams[b].jump_pending then
    return false;
  end;
  if beams[b].jump_pending & beams[b].emit = beams[b].jump_from then
    return false;
  end;
  if beams[b].queued = 0 then
    return true;
  end;
  if queue_len = 0 then
    return false;
  end;
  return queue[0].beam = b
         & (queue[0].seq != beams[b].emit | queue[0].epoch != beams[b].emit_parity);
end;

-- A resynchronization back by less than a window reuses sequence numbers of
-- the old window, so an entry leaves only in the epoch of its parity
function data_ready() : boolean;
begin
  return queue_len > 0 & beams[queue[0].beam].emit = queue[0].seq
         & queue[0].epoch = beams[queue[0].beam].emit_parity;
end;

function rob_busy() : boolean;
begin
  if data_ready() | (repairing & noted_behind = 0) then
    return true;
  end;
  for c : beam_t do
    if behind(c) | complete_head(c) | flagged_ready(c) then
      return true;
    end;
    if beams[c].jump_pending & beams[c].emit = beams[c].jump_from then
      return true;
    end;
  end;
  return false;
end;

function max_lag() : int_t;
var lag : int_t;
begin
  lag := 0;
  for c : beam_t do
    if beams[c].jump_pending then
      if sdiff(beams[c].jump_from, beams[c].emit) + sdiff(beams[c].head, beams[c].jump_to) > lag then
        lag := sdiff(beams[c].jump_from, beams[c].emit) + sdiff(beams[c].head, beams[c].jump_to);
      end;
    elsif sdiff(beams[c].head, beams[c].emit) > lag then
      lag := sdiff(beams[c].head, beams[c].emit);
    end;
  end;
  return lag;
end;

-- -----------------------------------------------------------------------------
-- Consumer side
-- -----------------------------------------------------------------------------
procedure deliver(b : beam_t; s : seq_t; epoch : boolean);
begin
  if consumer[b].jumped | !consumer[b].started then
    if !epoch then
      error "first slot of an epoch is not marked";
    end;
  elsif consumer[b].next != s then
    error "slot out of order, repeated or skipped";
  elsif epoch & !consumer[b].owed[s] then
    error "epoch start on a slot that starts no epoch";
  end;
  if consumer[b].owed[s] & !epoch then
    error "rejoin slot left without epoch start";
  end;
  consumer[b].owed[s] := false;
  consumer[b].started := true;
  consumer[b].jumped  := false;
  consumer[b].next    := wrap(s + 1);
end;

-- -----------------------------------------------------------------------------
-- Translation by whole blocks changes no decision, so every state is shifted
-- to put the time base in block zero.
-- -----------------------------------------------------------------------------
procedure shift_seq(var value : seq_t; amount : seq_t);
begin
  if !isundefined(value) then
    value := wrap(value - amount);
  end;
end;

procedure normalize();
var amount : seq_t; owed : array [seq_t] of boolean;
begin
  if synced then
    amount := time_base - time_base % BLOCK;
  else
    amount := 0;
  end;
  if amount != 0 then
    shift_seq(time_base, amount);
    for c : beam_t do
      shift_seq(beams[c].head, amount);
      shift_seq(beams[c].emit, amount);
      shift_seq(beams[c].reach, amount);
      shift_seq(beams[c].outside_seq, amount);
      shift_seq(beams[c].rejoin_seq, amount);
      for i : mark_t do
        shift_seq(beams[c].mark_seq[i], amount);
      end;
      shift_seq(beams[c].jump_from, amount);
      shift_seq(beams[c].jump_to, amount);
      shift_seq(consumer[c].next, amount);
      owed := consumer[c].owed;
      for s : seq_t do
        consumer[c].owed[s] := owed[wrap(s + amount)];
      end;
    end;
    for i : queue_t do
      shift_seq(queue[i].seq, amount);
    end;
    for f : buffer_t do
      shift_seq(content[f].seq, amount);
    end;
  end;
end;

-- -----------------------------------------------------------------------------
-- Rules
-- -----------------------------------------------------------------------------
-- Packets land near the time base, or far from it (restart or outage)
ruleset b : beam_t; offset : OFFSET_MIN..OFFSET_MAX do
  rule "packet"
    offset != 2 & max_lag() <= MAX_LAG & !exists c : beam_t do behind(c) end
  ==>
  begin
    if synced then
      accept_packet(b, wrap(time_base + offset));
    else
      accept_packet(b, wrap(offset));
    end;
    normalize();
  end;

  rule "far packet"
    offset = OFFSET_MIN & max_lag() <= MAX_LAG & !exists c : beam_t do behind(c) end
  ==>
  begin
    if synced then
      accept_packet(b, wrap(time_base + SEQ_MOD / 2));
    else
      accept_packet(b, SEQ_MOD / 2);
    end;
    normalize();
  end;
end;

ruleset b : beam_t do
  rule "beam times out"
    synced & beams[b].mode = LIVE
  ==>
  begin
    beams[b].mode := LOST;
    if all_lost() then
      outage := true;
    end;
  end;

  -- A rejoining beam that falls silent stays in its rejoin and stops returning
  rule "rejoining beam times out"
    returning(b)
  ==>
  begin
    beams[b].recent := false;
  end;

  rule "behind the time base"
    behind(b)
  ==>
  begin
    vacate_head(b);
  end;

  rule "complete head leaves"
    complete_head(b) & !behind(b)
  ==>
  begin
    vacate_head(b);
  end;

  rule "flagged slot leaves"
    flagged_ready(b)
  ==>
  var epoch : boolean;
  begin
    epoch := take_epoch(b, beams[b].emit);
    deliver(b, beams[b].emit, epoch);
    use_epoch(b, beams[b].emit);
    beams[b].emit := wrap(beams[b].emit + 1);
  end;

  rule "old epoch ends"
    beams[b].jump_pending & beams[b].emit = beams[b].jump_from
  ==>
  begin
    beams[b].emit := beams[b].jump_to;
    beams[b].jump_pending := false;
    undefine beams[b].jump_from;
    undefine beams[b].jump_to;
    beams[b].jump_epoch  := true;
    beams[b].emit_parity := !beams[b].emit_parity;
    consumer[b].jumped   := true;
    consumer[b].epoch    := !consumer[b].epoch;
  end;
end;

rule "data slot leaves"
  data_ready()
==>
var b : beam_t; t : token_t; epoch : boolean;
begin
  t := queue[0];
  b := t.beam;
  if !held[t.buffer] | at_nrm[t.buffer] then
    error "released buffer not held by the window";
  end;
  if content[t.buffer].beam != b | content[t.buffer].seq != t.seq then
    error "buffer holds another slot's data";
  end;
  if content[t.buffer].epoch != consumer[b].epoch then
    error "buffer sent outside its own epoch";
  end;
  epoch := take_epoch(b, t.seq);
  deliver(b, t.seq, epoch);
  use_epoch(b, t.seq);
  at_nrm[t.buffer] := true;
  queued[t.buffer] := false;
  noted[t.buffer]  := false;
  pop_queue();
  beams[b].queued := beams[b].queued - 1;
  beams[b].emit := wrap(beams[b].emit + 1);
end;

-- A queue entry read with a double-bit error is dropped. The copy names its
-- beam and buffer, and the buffer is released.
rule "queue entry lost"
  faults = 0 & queue_len > 0
==>
var t : token_t;
begin
  t := queue[0];
  held[t.buffer]   := false;
  queued[t.buffer] := false;
  noted[t.buffer]  := false;
  undefine content[t.buffer];
  pop_queue();
  beams[t.beam].queued := beams[t.beam].queued - 1;
  faults := 1;
end;

-- Lost in both copies: the beam keeps its count and the buffer stays held and
-- queued. The queue and the counts are noted for the repair.
rule "queue entry lost in both copies"
  faults = 0 & queue_len > 0
==>
begin
  for f : buffer_t do
    noted[f] := queued[f];
  end;
  for c : beam_t do
    beams[c].noted := beams[c].queued;
  end;
  noted_behind := queue_len - 1;
  repairing := true;
  for i : queue_t do
    if i + 1 < queue_len then
      queue[i] := queue[i + 1];
    end;
  end;
  queue_len := queue_len - 1;
  undefine queue[queue_len];
  faults := 1;
end;

rule "repair"
  repairing & noted_behind = 0
==>
begin
  for f : buffer_t do
    if noted[f] then
      held[f]   := false;
      queued[f] := false;
      noted[f]  := false;
      undefine content[f];
    end;
  end;
  for c : beam_t do
    beams[c].queued := beams[c].queued - beams[c].noted;
    beams[c].noted  := 0;
  end;
  repairing := false;
end;

ruleset f : buffer_t do
  rule "consumer returns a buffer"
    at_nrm[f]
  ==>
  begin
    held[f]   := false;
    at_nrm[f] := false;
    undefine content[f];
  end;
end;

-- -----------------------------------------------------------------------------
-- Start state and properties
-- -----------------------------------------------------------------------------
startstate
begin
  synced := false;
  outage := false;
  faults := 0;
  undefine time_base;
  queue_len := 0;
  undefine queue;
  for c : beam_t do
    beams[c].head          := 0;
    beams[c].emit          := 0;
    beams[c].reach         := 0;
    beams[c].outside_valid := false;
    beams[c].outside_kept  := false;
    undefine beams[c].outside_seq;
    beams[c].mode          := LIVE;
    undefine beams[c].rejoin_seq;
    beams[c].recent        := false;
    beams[c].marks         := 0;
    undefine beams[c].mark_seq;
    beams[c].jump_pending  := false;
    undefine beams[c].jump_from;
    undefine beams[c].jump_to;
    beams[c].jump_epoch    := false;
    beams[c].parity        := false;
    beams[c].emit_parity   := false;
    beams[c].queued        := 0;
    beams[c].noted         := 0;
    for s : slot_t do
      beams[c].table[s].has_buffer := false;
      undefine beams[c].table[s].buffer;
    end;
    consumer[c].started := false;
    consumer[c].jumped  := false;
    consumer[c].epoch   := false;
    undefine consumer[c].next;
    for s : seq_t do
      consumer[c].owed[s] := false;
    end;
  end;
  for f : buffer_t do
    held[f]   := false;
    queued[f] := false;
    at_nrm[f] := false;
    noted[f]  := false;
    undefine content[f];
  end;
  noted_behind := 0;
  repairing := false;
end;

-- Places of a held buffer: a window slot, a queue entry, pmt_nrm, or a queue
-- entry lost in both copies (queued with no entry naming it)
function buffers_placed() : boolean;
var places : array [buffer_t] of int_t; listed : array [buffer_t] of boolean;
begin
  for f : buffer_t do
    places[f] := 0;
    listed[f] := false;
  end;
  for c : beam_t do
    for s : slot_t do
      if beams[c].table[s].has_buffer then
        places[beams[c].table[s].buffer] := places[beams[c].table[s].buffer] + 1;
      end;
    end;
  end;
  for i : queue_t do
    if i < queue_len then
      places[queue[i].buffer] := places[queue[i].buffer] + 1;
      listed[queue[i].buffer] := true;
    end;
  end;
  for f : buffer_t do
    if at_nrm[f] then
      places[f] := places[f] + 1;
    end;
    if queued[f] & !listed[f] then
      places[f] := places[f] + 1;
    end;
    if places[f] != (held[f] ? 1 : 0) then
      return false;
    end;
  end;
  return true;
end;

invariant "held buffer in exactly one place, free buffer in none"
  buffers_placed();

invariant "queue bitmap covers the queue"
  forall i : queue_t do
    i < queue_len -> queued[queue[i].buffer]
  end;

invariant "only a repair holds a buffer lost in both copies"
  forall f : buffer_t do
    (queued[f] & !exists i : queue_t do i < queue_len & queue[i].buffer = f end)
    -> (repairing & noted[f])
  end;

invariant "window never behind its emitter"
  forall c : beam_t do
    beams[c].jump_pending | sdiff(beams[c].head, beams[c].emit) >= 0
  end;

invariant "quiescent window has released everything behind it"
  rob_busy() |
  forall c : beam_t do
    (beams[c].emit = beams[c].head & !beams[c].jump_pending & beams[c].queued = 0
     & (!synced | sdiff(time_base, beams[c].head) < WINDOW))
  end
  & !repairing;
