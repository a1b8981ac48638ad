-- =============================================================================
-- pmt_rob_pipeline.m : slot pipeline of one beam, cycle by cycle
-- =============================================================================
-- One beam, a window of two slots, two channel blocks per spectrum, two
-- payload words per packet, a pool of two buffers. One rule is one clock
-- cycle. Each state is shifted so the window head is zero. Buffers are taken
-- through the two-stage search for the lowest free one.

const
  SEQ_MOD   : 16;
  WINDOW    : 2;
  BLOCKS    : 2;
  WORDS     : 2;
  BUFFERS   : 2;
  MAX_LAG   : 1;

type
  int_t    : -16..16;
  seq_t    : 0..SEQ_MOD-1;
  slot_t   : 0..WINDOW-1;
  cb_t     : 0..BLOCKS-1;
  word_t   : 0..WORDS;
  buffer_t : 0..BUFFERS-1;
  queue_t  : 0..BUFFERS-1;
  count_t  : 0..BUFFERS;
  offset_t : -1..3;
  owner_t  : enum {FREE, WRITER, SLOT, QUEUED, CONSUMER};
  target_t : enum {NONE, SHARED, PENDING};
  phase_t  : enum {IDLE, PAYLOAD};

  present_t : array [cb_t] of boolean;

  entry_t : record
    has_buffer : boolean;
    buffer     : buffer_t;
    present    : present_t;
  end;

  table_t : array [slot_t] of entry_t;

  install_t : record
    valid   : boolean;
    seq     : seq_t;
    buffer  : buffer_t;
    present : present_t;
  end;

  packet_t : record
    phase    : phase_t;
    seq      : seq_t;
    block    : cb_t;
    words    : word_t;
    target   : target_t;
    buffer   : buffer_t;
    enable   : boolean;
  end;

  token_t : record
    seq     : seq_t;
    buffer  : buffer_t;
    present : present_t;
  end;

  region_t : record
    seq   : seq_t;
    words : word_t;
  end;

var
  head      : seq_t;
  walk      : seq_t;
  emit      : seq_t;
  time_base : seq_t;
  table     : table_t;
  install   : install_t;
  packet    : packet_t;
  first_valid  : boolean;
  first_buf    : buffer_t;
  search_valid : boolean;
  search_buf   : buffer_t;
  settle       : 0..2;
  queue     : array [queue_t] of token_t;
  queue_len : count_t;
  owner     : array [buffer_t] of owner_t;
  region    : array [buffer_t] of array [cb_t] of region_t;
  consumer_next : seq_t;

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

-- Slot entry holds this sequence once the walk has reached its window
function physical(s : seq_t; w : seq_t) : boolean;
begin
  return sdiff(s, w) >= 0 & sdiff(s, w) < WINDOW;
end;

function data_in_walk(w : seq_t; h : seq_t; tab : table_t) : boolean;
begin
  for i : 0..WINDOW-1 do
    if sdiff(wrap(w + i), h) < 0 then
      if tab[wrap(w + i) % WINDOW].has_buffer then
        return true;
      end;
    end;
  end;
  return false;
end;

function complete(s : seq_t; tab : table_t) : boolean;
begin
  if !tab[s % WINDOW].has_buffer then
    return false;
  end;
  for k : cb_t do
    if !tab[s % WINDOW].present[k] then
      return false;
    end;
  end;
  return true;
end;

procedure take_buffer(f : buffer_t; holder : owner_t; taker : owner_t);
begin
  if owner[f] != holder then
    error "buffer changes hands from the wrong owner";
  end;
  owner[f] := taker;
end;

-- A packet buffer that is not placed is released at the end of frame
procedure release_pending();
begin
  if packet.target = PENDING then
    take_buffer(packet.buffer, WRITER, FREE);
    undefine region[packet.buffer];
  end;
end;

procedure clear_packet();
begin
  packet.phase := IDLE;
  undefine packet.seq;
  undefine packet.block;
  undefine packet.words;
  undefine packet.target;
  undefine packet.buffer;
  undefine packet.enable;
end;

-- -----------------------------------------------------------------------------
-- One clock cycle. Environment inputs: a packet start (offset, block), the
-- end of frame status, a time base step between packets, consumer ready and
-- consumer return.
-- -----------------------------------------------------------------------------
procedure cycle(start : boolean; offset : offset_t; block : cb_t; good : boolean;
                step : boolean; ready : boolean; give_back : boolean; back : buffer_t);
var
  s        : seq_t;
  slot     : slot_t;
  commit   : boolean;
  walked   : boolean;
  vacated  : boolean;
  vac_slot : slot_t;
  new_head : seq_t;
  installed : boolean;
  t        : token_t;
  found    : boolean;
  late     : boolean;
  dup      : boolean;
  o_head   : seq_t;
  o_walk   : seq_t;
  o_emit   : seq_t;
  o_table  : table_t;
  o_install : install_t;
  o_queue  : array [queue_t] of token_t;
  o_queue_len : count_t;
  o_owner  : array [buffer_t] of owner_t;
  popped   : boolean;
begin
  o_owner := owner;
  o_head := head;
  o_walk := walk;
  o_emit := emit;
  o_table := table;
  o_install := install;
  o_queue := queue;
  o_queue_len := queue_len;
  popped := false;
  walked := false;
  vacated := false;
  installed := false;
  new_head := head;

  -- Consumer return of a buffer it has finished reading
  if give_back then
    if owner[back] != CONSUMER then
      error "return of a buffer the consumer does not hold";
    end;
    owner[back] := FREE;
    undefine region[back];
  end;

  -- Walk: vacate one entry behind the head, or a complete head
  if o_walk != o_head | complete(o_head, o_table) then
    walked := true;
    if o_walk != o_head & !data_in_walk(o_walk, o_head, o_table) then
      walk := o_head;
    else
      slot := o_walk % WINDOW;
      if o_table[slot].has_buffer then
        if queue_len = BUFFERS then
          error "data queue overflow";
        end;
        queue[queue_len].seq     := walk;
        queue[queue_len].buffer  := table[slot].buffer;
        queue[queue_len].present := table[slot].present;
        queue_len := queue_len + 1;
        take_buffer(table[slot].buffer, SLOT, QUEUED);
        if packet.phase = PAYLOAD & packet.target = SHARED then
          if packet.buffer = table[slot].buffer then
            packet.enable := false;
          end;
        end;
        table[slot].has_buffer := false;
        undefine table[slot].buffer;
        for k : cb_t do
          table[slot].present[k] := false;
        end;
      end;
      vacated := true;
      vac_slot := slot;
      if o_walk = o_head then
        new_head := wrap(o_head + 1);
      end;
      walk := wrap(o_walk + 1);
    end;
  end;

  -- Pending install once its entry is in the walked window
  if o_install.valid then
    if physical(o_install.seq, o_walk) then
      slot := o_install.seq % WINDOW;
      if o_table[slot].has_buffer then
        error "install into an occupied entry";
      end;
      if vacated & vac_slot = slot then
        error "install and vacate meet on one entry";
      end;
      table[slot].has_buffer := true;
      table[slot].buffer     := install.buffer;
      table[slot].present    := install.present;
      take_buffer(install.buffer, WRITER, SLOT);
      install.valid := false;
      undefine install.seq;
      undefine install.buffer;
      for k : cb_t do
        install.present[k] := false;
      end;
      installed := true;
    end;
  end;

  -- Payload word and end of frame
  if packet.phase = PAYLOAD then
    if packet.target != NONE & packet.enable then
      if owner[packet.buffer] != WRITER & owner[packet.buffer] != SLOT then
        error "payload written into a buffer the window does not hold";
      end;
      if region[packet.buffer][packet.block].words = 0 then
        region[packet.buffer][packet.block].seq := packet.seq;
      elsif region[packet.buffer][packet.block].seq != packet.seq then
        error "two slots write one buffer region";
      end;
      region[packet.buffer][packet.block].words := region[packet.buffer][packet.block].words + 1;
    end;
    packet.words := packet.words + 1;

    if packet.words = WORDS then
      s := packet.seq;
      slot := s % WINDOW;
      late := sdiff(s, o_head) < 0;
      dup := false;
      if !late then
        if physical(s, o_walk) & o_table[slot].has_buffer then
          dup := o_table[slot].present[packet.block];
        elsif o_install.valid & o_install.seq = s then
          dup := o_install.present[packet.block];
        end;
      end;
      if !good | late | sdiff(s, time_base) > WINDOW | dup then
        release_pending();
      elsif packet.target = SHARED then
        if !packet.enable then
          error "shared slot vacated without the packet being late";
        end;
        if physical(s, o_walk) & o_table[slot].has_buffer & o_table[slot].buffer = packet.buffer then
          if vacated & vac_slot = slot then
            error "present bit set on an entry being vacated";
          end;
          table[slot].present[packet.block] := true;
        elsif o_install.valid & o_install.seq = s then
          if installed then
            -- merged into the install write of this cycle
            table[slot].present[packet.block] := true;
          else
            install.present[packet.block] := true;
          end;
        else
          error "shared buffer left its slot";
        end;
      elsif packet.target = PENDING then
        if sdiff(s, o_head) >= WINDOW then
          new_head := wrap(s - WINDOW + 1);
        end;
        if install.valid then
          error "second pending install";
        end;
        install.valid := true;
        install.seq := s;
        install.buffer := packet.buffer;
        for k : cb_t do
          install.present[k] := (k = packet.block);
        end;
      else
        -- Overrun: the window still slides
        if sdiff(s, o_head) >= WINDOW then
          new_head := wrap(s - WINDOW + 1);
        end;
      end;
      clear_packet();
    end;
  end;

  -- Header lookup
  if start then
    if packet.phase != IDLE then
      error "packet start during a packet";
    end;
    s := wrap(o_head + offset);
    packet.phase := PAYLOAD;
    packet.seq := s;
    packet.block := block;
    packet.words := 0;
    packet.enable := true;
    slot := s % WINDOW;
    if sdiff(s, o_head) < 0 then
      packet.target := NONE;
    elsif o_install.valid & o_install.seq = s then
      if o_install.present[block] then
        packet.target := NONE;
      else
        packet.target := SHARED;
        packet.buffer := o_install.buffer;
        region[o_install.buffer][block].words := 0;
      end;
    elsif physical(s, o_walk) & o_table[slot].has_buffer then
      if o_table[slot].present[block] then
        packet.target := NONE;
      else
        packet.target := SHARED;
        packet.buffer := o_table[slot].buffer;
        region[o_table[slot].buffer][block].words := 0;
        if vacated & vac_slot = slot then
          error "lookup shares an entry being vacated";
        end;
      end;
    elsif search_valid & settle = 0 then
      packet.target := PENDING;
      packet.buffer := search_buf;
      take_buffer(search_buf, FREE, WRITER);
      for k : cb_t do
        region[search_buf][k].words := 0;
      end;
      settle := 2;
    else
      packet.target := NONE;
    end;
    if packet.target = NONE then
      undefine packet.buffer;
    end;
  end;

  -- Emitter towards the consumer
  if ready then
    if o_queue_len > 0 & o_queue[0].seq = o_emit then
      t := o_queue[0];
      for k : cb_t do
        if t.present[k] then
          if region[t.buffer][k].words != WORDS | region[t.buffer][k].seq != t.seq then
            error "present block not fully written by its own packet";
          end;
        end;
      end;
      take_buffer(t.buffer, QUEUED, CONSUMER);
      for i : queue_t do
        if i + 1 < queue_len then
          queue[i] := queue[i + 1];
        end;
      end;
      queue_len := queue_len - 1;
      undefine queue[queue_len];
      if consumer_next != emit then
        error "slot out of order";
      end;
      consumer_next := wrap(emit + 1);
      emit := wrap(emit + 1);
    elsif o_emit != o_walk then
      if o_queue_len > 0 & sdiff(o_queue[0].seq, o_emit) < 0 then
        error "queued slot passed by the emitter";
      end;
      if consumer_next != emit then
        error "slot out of order";
      end;
      consumer_next := wrap(emit + 1);
      emit := wrap(emit + 1);
    end;
  end;

  -- Search stages, from the owners at the start of the cycle
  if !(start & packet.target = PENDING) & settle > 0 then
    settle := settle - 1;
  end;
  search_valid := first_valid;
  if first_valid then
    search_buf := first_buf;
  else
    undefine search_buf;
  end;
  found := false;
  for f : buffer_t do
    if !found & o_owner[f] = FREE then
      found := true;
      first_buf := f;
    end;
  end;
  first_valid := found;
  if !found then
    undefine first_buf;
  end;

  -- Time base step from another beam, only between packets
  if step then
    time_base := wrap(time_base + 1);
  end;

  -- Head follows the time base
  if sdiff(time_base, new_head) >= WINDOW then
    new_head := wrap(time_base - WINDOW + 1);
  end;
  if sdiff(new_head, head) < 0 then
    error "head moved back";
  end;
  head := new_head;
end;

-- -----------------------------------------------------------------------------
-- Shift every sequence so the head is zero
-- -----------------------------------------------------------------------------
procedure shift_seq(var value : seq_t; amount : seq_t);
begin
  if !isundefined(value) then
    value := wrap(value - amount);
  end;
end;

procedure normalize();
var amount : seq_t; rotated : array [slot_t] of entry_t;
begin
  amount := head;
  for i : slot_t do
    rotated[wrap(i - amount) % WINDOW] := table[i];
  end;
  table := rotated;
  shift_seq(head, amount);
  shift_seq(walk, amount);
  shift_seq(emit, amount);
  shift_seq(time_base, amount);
  shift_seq(install.seq, amount);
  shift_seq(packet.seq, amount);
  shift_seq(consumer_next, amount);
  for i : queue_t do
    shift_seq(queue[i].seq, amount);
  end;
  for f : buffer_t do
    for k : cb_t do
      shift_seq(region[f][k].seq, amount);
    end;
  end;
end;

function lag() : int_t;
begin
  return sdiff(head, emit);
end;

-- -----------------------------------------------------------------------------
-- Rules
-- -----------------------------------------------------------------------------
ruleset offset : offset_t; block : cb_t; good : boolean; ready : boolean do
  rule "cycle with a packet start"
    packet.phase = IDLE & good & lag() <= MAX_LAG
  ==>
  begin
    cycle(true, offset, block, true, false, ready, false, 0);
    normalize();
  end;

  rule "cycle that ends a packet"
    packet.phase = PAYLOAD & packet.words = WORDS - 1 & offset = 0 & block = 0
  ==>
  begin
    cycle(false, 0, 0, good, false, ready, false, 0);
    normalize();
  end;
end;

ruleset ready : boolean; step : boolean; give : boolean; back : buffer_t do
  rule "cycle without a packet event"
    (packet.phase = IDLE | packet.words < WORDS - 1)
    & (!step | (packet.phase = IDLE & lag() <= MAX_LAG & sdiff(time_base, head) < WINDOW + 1))
    & (!give | owner[back] = CONSUMER) & (give | back = 0)
  ==>
  begin
    cycle(false, 0, 0, true, step, ready, give, back);
    normalize();
  end;
end;

startstate
begin
  head := 0;
  walk := 0;
  emit := 0;
  time_base := 0;
  for i : slot_t do
    table[i].has_buffer := false;
    undefine table[i].buffer;
    for k : cb_t do
      table[i].present[k] := false;
    end;
  end;
  install.valid := false;
  undefine install.seq;
  undefine install.buffer;
  for k : cb_t do
    install.present[k] := false;
  end;
  clear_packet();
  first_valid  := false;
  undefine first_buf;
  search_valid := false;
  undefine search_buf;
  settle       := 2;
  queue_len := 0;
  undefine queue;
  for f : buffer_t do
    owner[f] := FREE;
  end;
  undefine region;
  consumer_next := 0;
end;

invariant "walk never passes the head"
  sdiff(head, walk) >= 0;

invariant "emitter never passes the walk"
  sdiff(walk, emit) >= 0;

invariant "pending install resolves before the next end of frame"
  !install.valid | packet.phase = IDLE | packet.words < WORDS - 1 | physical(install.seq, walk);

invariant "every buffer has one holder"
  forall f : buffer_t do
    (owner[f] = SLOT) = exists i : slot_t do table[i].has_buffer & table[i].buffer = f end
    & (owner[f] = QUEUED) = exists i : queue_t do i < queue_len & queue[i].buffer = f end
    & (owner[f] = WRITER) = ((packet.phase = PAYLOAD & packet.target = PENDING & packet.buffer = f)
                             | (install.valid & install.buffer = f))
  end;
