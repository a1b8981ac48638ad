.. =============================================================================
.. reorder.rst : reorder window pmt_rob
.. =============================================================================

Reorder Window (pmt_rob)
========================

1. Design
---------

pmt_rob turns the admitted packets of pmt_ing into spectrum slots that leave
towards pmt_nrm exactly once each, in sequence order per beam. Each beam has a
window of ROB_WINDOW (16) slots starting at its head. Slot state is kept apart
from storage. A slot holds one buffer of a shared pool of POOL_BUFFERS
buffers, taken when the first packet of its spectrum arrives and released
when pmt_nrm returns it after its last read. Ownership is explicit: a held
bit per buffer is set when a header takes the buffer and cleared only by a
release (section 10), and a buffer is taken only while its bit is clear. A
spectrum of which no packet arrived leaves as a flagged slot without a
buffer.

A slot leaves the window in three steps. The window head passes it, which is a
decision about sequence numbers only. The walk then moves its buffer, if it
has one, into the data queue, a FIFO of POOL_BUFFERS entries shared by all
beams. The emitter finally sends one slot token per sequence number on
pmt_slot_if, taking flagged slots from a per-beam counter and data slots from
the queue. Because each queue entry holds a buffer, the queue can never
overflow, and because empty slots need no storage, a slide of any length
frees the window at once.

The time base is a sequence number common to all beams. A beam whose head
falls ROB_WINDOW or more behind it releases slots until it is back inside, so
a silent or slow beam keeps pace with the others and every beam keeps leaving
slots.

The slot table (buffer number, present blocks and a buffer bit for every slot
of every beam) is held in flops. At full size it has 7,680 bits, of which the
buffer numbers are 5,120. Every cycle the complete-head scan reads all 16
slots of one beam and the walk tests all 16 slots of another, while the header
lookup, the walk, a pending placement and the decision at ``done`` each read
or write a further slot. A RAM would need several read and write ports and
would add a cycle to the lookup and the walk, so the table stays in flops.
Only the buffer numbers could move to a pair of 512 x 10 register files, one
per read port, at the cost of that cycle.

The per-beam state of the window, the time base and the emitter (head, walk,
mode, rejoin sequence, reach, outside record, next sequence to send) is
compared for every beam in every cycle, so it stays in flops as well. The
time of the last accepted packet is read for one beam per cycle, but a
resynchronization writes it for every beam at once, which a RAM port cannot
do.

The data queue and the queue copy are RAMs with one read and one write port.
Their instances set MACRO_MIN_BITS to 0, so both are placed on register-file
macros at every size, although at the reduced size each array is smaller
than the 4,096 bits from which a wrapper otherwise uses a macro. In flops
their read multiplexers and write enables would take more than a third of
the unit's cells.

All sequence numbers are compared in serial arithmetic on 32 bits: a is after
b when (a - b) mod 2^32 lies in 1 to 2^31 - 1. Sequence wrap is therefore
ordinary.

2. Ports
--------

The ports are listed in the table below.

===================  =========  ==========================================================
Port                 Direction  Meaning
===================  =========  ==========================================================
clk                  in         core clock
reset                in         synchronous reset, active high
cfg_reorder          in         configuration (section 3)
commit_pending       in         a configuration commit is waiting for commit_block
commit_block         in         first block (sequence / 32) of the committed bank
commit_new_epoch     in         the commit starts a new epoch at commit_block
current_bank         in         bank in use before the commit
commit_passed        out        one-cycle pulse, the commit has passed (section 7.5)
beam_lost            out        NUM_BEAMS bits, beam declared lost and not yet live again (section 8)
beam_ahead           out        NUM_BEAMS bits, beam more than a window ahead of the time base (section 5)
pkt                  sink       pmt_pkt_if, admitted packets
slot                 source     pmt_slot_if, slot tokens, pool reads and buffer returns
count                source     pmt_count_if, counter increments
log                  source     pmt_log_if, error-log events
scrub                responder  pmt_scrub_if, scrub pacing of the three ECC RAMs (section 10.2)
===================  =========  ==========================================================

3. Configuration
----------------

The fields of cfg_reorder are given in the next table. pmt_rob registers them
and reads the copy at every use, so a change applies one cycle later. They
may change at any time, but a change takes effect cleanly only while no
packets arrive.

=============  =====  ===================================================================
Field          Bits   Meaning
=============  =====  ===================================================================
max_jump       16     largest step of the time base, in spectra; 32 to 32,767
beam_timeout   32     core cycles without an accepted packet before a beam is lost; 0 = never
resync_beams   4      quorum Q; 0 counts as 1, values above NUM_BEAMS count as NUM_BEAMS
=============  =====  ===================================================================

The quorum is 2 by default at the reduced size. max_jump must cover the
longest loss burst to be bridged without a new epoch (64 spectra). max_jump
and resync_beams are read at the header lookup (sections 5 and 9), so a new
value applies from the next packet on.

4. Packet interface
-------------------

pmt_rob relies on the packet order of pmt_ing. ``start`` comes alone, the
payload words follow from the next cycle on, and ``done`` comes alone after
the last word. The next ``start`` comes after ``done``. A packet is good when
``good`` is set at ``done`` and exactly PACKET_WORDS (32) words arrived. Other
packets are aborted.

The header is looked up in the cycle after ``start``. The payload is written
into the pool as it arrives and the packet is decided at ``done``, so every
state change caused by a packet happens at its ``done``. A bad frame changes
nothing but the ABORTED counter.

5. Time base
------------

Before the first resynchronization (section 9) there is no time base, and
every packet is an outside packet. Afterwards the time base T follows the
counting beams. While at least one beam is live (its beam_lost bit of
section 8 is clear), the counting beams are the live beams. While every beam
is lost, they are the returning beams: the rejoining beams (section 8) with
an accepted packet (section 6) in the last beam_timeout core cycles. While
every beam is lost and none is returning, every beam counts. The quorum in
force is

    Qe = max(1, min(Q, L))

L is the number of live beams, or while every beam is lost the number of
returning beams. Q, L and the counting beams are taken in the cycle of the
header lookup of each packet, so a loss, a rejoin or the end of a return
during a packet counts from the next packet on.

After an outage of every beam, the time base is provisional until enough
beams carry it again. The carrying beams are the live beams and the returning
beams, and C is their number at the header lookup. The time base is
provisional in every cycle in which every beam is lost. After that it stays
provisional until a good packet whose header lookup found at least Q carrying
beams ends while some beam is not lost, or until a resynchronization. A
packet whose lookup finds the time base provisional and fewer than Q carrying
beams is decided under the provisional rules, in which the lost beams that
are not returning form a second group that can move the stream elsewhere:

- a packet of a beam of that group that lies before the beam's head at the
  header lookup is an outside packet (case 1 of section 6), not a late one,
  and so is one that lies more than ROB_WINDOW after T while at least one
  beam carries T, not an ahead one;
- the group counts for a resynchronization (section 9), which needs C + 1 of
  its beams to agree, one more than the beams that carry T;
- a move of T clears the outside records of the counting beams only, so the
  group's records outlast the steps of the beams that carry T.

After an outage of every beam, the first packet therefore counts alone (L is
0) and sets T. Its beam starts its rejoin (or is live at once at a block
boundary) and from then on counts together with the beams that start theirs.
A beam that comes back more than a window ahead of the returning beams does
not move T. Its packets are outside packets while the provisional rules
hold, and AHEAD once Q beams carry T, as while beams are live. When the
first packet came from a beam that has slipped, ahead or behind, the beams
that come back more than a window away from it record outside packets, and
once C + 1 of them agree they resynchronize the stream at the first block
boundary at or after their newest packet, also after the slipped beam is
live again. The slipped beam's packets are then AHEAD or LATE while it stays
more than a window away. A
returning beam that falls silent before its rejoin slot stops counting after
beam_timeout cycles, so that it cannot hold T for the beams that come back
after it.

Each beam b keeps reach(b), the newest sequence of a good packet of b that
was not an outside packet. When a good packet of sequence q on beam b is not
outside, reach(b) becomes q if q is after it. T then becomes v, the newest
sequence from q - ROB_WINDOW to q that at least Qe counting beams have
reached (reach at or after v), if there is such a v and it is after T. T
changes at no other time but at a resynchronization (section 9).

After a packet, T is therefore the newest sequence that Qe counting beams
have reached whenever that sequence lies from q - ROB_WINDOW to q. When it
lies further behind q, the packet is more than ROB_WINDOW after both it and
T, so the packet is AHEAD (case 2 of section 6) either way, and T does not
move. The step is at most max_jump, because a larger one is an outside
packet. It follows that:

- while at least Q beams are live, Qe equals Q, and a beam that jumps ahead
  moves T only together with Q - 1 other counting beams;
- a lost or rejoining beam moves T only while every beam is lost, a lost
  beam only while no beam is returning, and a rejoining beam only while it
  is returning;
- beams that send nothing hold T only until they are declared lost. The
  next packet of a live beam after a loss that lowers Qe moves T to the
  newest sequence that Qe live beams have reached, if that lies within
  ROB_WINDOW behind the packet.

A beam whose head has been pushed by the time base has reach raised to
head - 1, so that a silent beam's reach never ages past half the sequence
space. The raise never changes T, because head - 1 is then at most T - 16.

Whenever T moves, the outside records of all beams (section 9) are cleared,
or under the provisional rules those of the counting beams only.

beam_ahead(b) is set while the time base exists and reach(b) - T is greater
than ROB_WINDOW, so it rises with the first AHEAD packet of the beam (case 2
of section 6) and falls when T comes within a window of reach(b) or at a
resynchronization. It is registered, so it follows the state one cycle late.
pmt_coi does not wait for a beam while its bit is set.

T, the beam counts and the newest consistent outside sequence are computed
during the payload of the packet. Every beam is compared with the packet at
the header lookup. For T, each counting beam c holds its distance
q - reach(c), limited to ROB_WINDOW + 1, and 0 when c is b or its reach is
at or after q. A beam that does not count holds ROB_WINDOW + 1. The Qe-th
smallest distance d is selected one bit per cycle, and v is q - d when d is
at most ROB_WINDOW. A tree with one level per clock cycle sums and selects
the resynchronization counts over the beams in log2(NUM_BEAMS) further
cycles, and one more cycle compares the counts with Qe, and C with Q for the
provisional rules. A good packet has
PACKET_WORDS payload words, so the results are ready well before its
``done``. The bound checker asserts this.

6. Packet cases
---------------

A good packet of sequence q on beam b is decided by the first case that
applies in the table below, with T taken after the update of section 5 and
head(b) at ``done``.

====  ==============================================================  ===========  ========================================
Rank  Condition                                                       Counter      Action
====  ==============================================================  ===========  ========================================
1     no time base yet, or q - T beyond +max_jump or -max_jump, or    OUTSIDE      outside record, resync check (section 9)
      q before head(b) or after T + ROB_WINDOW at the lookup, b in
      the second group of the provisional rules (section 5)
2     q - T > ROB_WINDOW                                              AHEAD        dropped, beam reported (log once)
3     q before head(b)                                                LATE         dropped
4     beam lost, and q not at a block boundary or no mark free for    REJOIN_DROP  rejoin starts if a mark is free
      R (section 7.4)                                                              (section 8), dropped
5     beam rejoining, q before its rejoin sequence R                  REJOIN_DROP  dropped
6     slot q already holds this channel block                         DUPLICATE    dropped
7     slot q holds a buffer, or one could be taken at the header      WRITTEN      block written, present set
8     otherwise                                                       OVERRUN      dropped, the slot leaves flagged
====  ==============================================================  ===========  ========================================

In cases 4 to 8, when q lies past the window (q - head(b) >= ROB_WINDOW), the
window slides first, so that it ends at q: head(b) becomes q - 15. A lost beam
whose packet lies exactly at a block boundary rejoins, when a mark is free,
and is decided from case 6 on. A packet of a beam in cases 2 to 8 is an
accepted packet for the beam timeout in cases 4 to 8, and in case 3 while
the beam's head has not moved since the last resynchronization (section 9).

The buffer is taken at the header lookup. If the slot already has a buffer, the
packet writes into it at its channel block. Otherwise a buffer is taken from
the pool (section 10), and it is placed in the slot at ``done`` in case 7. In
every other case, a bad frame included, the buffer is released at ``done``.
When no buffer is free at the header, the packet can only end in cases 1 to 6
or 8.

7. Slot release
---------------

7.1 Window head
~~~~~~~~~~~~~~~

head(b) moves forward only, by three rules:

- the slot at the head has every channel block present (the head passes
  every consecutive complete slot two cycles after the packet that
  completed them, or within NUM_BEAMS + 1 cycles after another rule moved
  the head onto them),
- a slide (section 6),
- the time base: while T - head(b) >= ROB_WINDOW, head(b) becomes T - 15.

A slot leaves the window when the head passes it, whatever it holds. It
leaves flagged when any channel block is missing. Packets for a slot behind
the head are late.

7.2 Order
~~~~~~~~~

Tokens of one beam leave in sequence order, one per sequence number, from the
epoch start on, without gaps or repeats. The interleaving of beams is free.
The emitter sends a data token when the oldest queue entry is the next slot
of its beam in the same epoch. A resynchronization to an earlier sequence can
give the new epoch sequence numbers that the old window still holds, so each
queue entry carries the parity of its epoch, and an entry of the new epoch
waits until its beam has sent the last slot of the old one. Otherwise it sends a flagged token for a beam whose next slot has
left the window and has no buffer, choosing among such beams round robin. A
beam with buffers waiting in the queue behind another beam's entry sends no
flagged tokens until its entry reaches the front.

7.3 Token fields
~~~~~~~~~~~~~~~~

The fields of slot_token_t are given in the next table.

============  ===================================================================
Field         Value
============  ===================================================================
beam          beam of the slot
seq           sequence number of the slot
epoch_start   first slot of an epoch (section 7.4)
bank          the bank of section 7.5
has_buffer    set when at least one channel block is present
buffer        buffer number when has_buffer is set
present       bit k set when channel block k was written by a good packet
============  ===================================================================

A slot has a buffer exactly when a block is present. pmt_nrm must return
every buffer of a token with has_buffer set.

7.4 Epoch starts
~~~~~~~~~~~~~~~~

epoch_start is set on the first slot of each beam after a resynchronization
(section 9), on the rejoin slot R of a lost beam (section 8), and on the
first slot of the first block of each beam that gets the new bank of a
commit made with commit_new_epoch (Registers, section 4.2).

That block starts at the first slot of the beam at a block boundary whose
bank field (section 7.3) carries the new bank. The slot is commit_block x 32
if the beam sends it in or after the cycle in which commit_pending rises,
and otherwise the next block boundary of the beam. The beam owes the epoch
start to that slot until it leaves, also after commit_pending has fallen, so
a commit that completes when every beam is at a block boundary past
commit_block (section 7.5) still starts the epoch on the next block of every
beam.

The emitter keeps two marks per beam for epoch starts still to be sent: the
start after the first resynchronization and rejoin slots. A rejoin marks R
in a free mark, so R carries epoch_start also when an earlier start of the
beam has not been sent yet, as the slots between them can hold data. No
mark is free while both marks of the beam are in use or while the beam
still finishes an old epoch after a resynchronization (section 9), whose
end is tracked apart from the marks. Either needs a slot of the beam that
left the window beam_timeout or more cycles earlier to be still unsent,
that is, slot tokens stalled for that long. Meanwhile the beam starts no
rejoin (section 8). A mark is freed in the cycle in which the token of its
slot is offered on pmt_slot_if (token_valid rises with it), and a
resynchronization frees the marks that lie after the end of the old epoch.

7.5 Commit
~~~~~~~~~~

The bank field of a slot is !current_bank while commit_pending is set and
the slot's block is at or after commit_block, and current_bank otherwise. A
block that the beam has begun (its next slot is not at a block boundary) in
the cycle in which commit_pending rises keeps current_bank to its end, so the
bank of a beam changes only at a block boundary.

commit_passed pulses for one cycle, once per rising commit_pending, in the
cycle after the next slot to leave of every beam lies after slot commit_block
x 32 and outside a block begun under the old bank. Later tokens carry the new
bank both before and after the register block switches current_bank. A beam
that stops inside a block begun under the old bank therefore holds the commit
until it moves on. Before the first resynchronization commit_passed pulses two
cycles after commit_pending rises.

8. Lost beam and rejoin
-----------------------

A live beam with no accepted packet for beam_timeout core cycles is lost.
Beams are timed only after the first resynchronization. The timeout is checked for one beam per cycle in turn, so the declaration
comes up to NUM_BEAMS cycles after the limit. It is counted (BEAM_LOST) and
logged. A lost beam keeps leaving flagged slots at the pace of the time base
through the rule of section 7.1.

A loss is declared once: a beam that is lost or rejoining is not declared
lost again until it is live, that is, until its rejoin
completes or a resynchronization (section 9) clears its state. A rejoining
beam that falls silent again before R therefore stays in its rejoin, leaves
flagged slots, and becomes live when its head passes R.

beam_lost(b) is set in the cycle after the declaration and stays set while
the beam is lost or rejoining. It falls in the cycle after the beam is live
again. While it is set, the beam is not a counting beam (section 5) unless
every beam is lost, so it moves neither the time base nor a
resynchronization.

The timeout check of a rejoining beam declares nothing: a rejoining beam
with no accepted packet for beam_timeout core cycles is no longer returning
(section 5) until its next accepted packet. The check runs in the same turn
of one beam per cycle. It is neither counted nor logged.

The first packet of a lost beam that reaches case 4 of section 6 starts the
rejoin. R is the first block boundary (sequence with the five low bits zero)
at or after q. The beam drops its packets before R (REJOIN_DROP) and is live
again with its first packet at or after R, or when its head passes R. The
rejoin is logged with R, and slot R carries epoch_start. The other beams are
not affected. While no mark is free for R (section 7.4), the packets of the
lost beam that reach case 4 are dropped as REJOIN_DROP and start no rejoin,
so the beam stays lost and is not returning.

9. Resynchronization
--------------------

A good packet of sequence q is outside when there is no time base, when q - T
is beyond max_jump in either direction, or when, under the provisional rules
of section 5, its beam is lost and not returning and q lies before the beam's
head at the header lookup, or more than ROB_WINDOW after T while at least one
beam carries T. Its beam records q as its outside sequence. When b is a
counting beam (section 5), the counting beams whose outside record lies
within max_jump of q (b included) are consistent with it, and at least Qe of
them are needed. Under the provisional rules, when b is lost and not
returning, the lost beams that are not returning take the place of the
counting beams, and at least C + 1 of them are needed. When enough beams are
consistent and no beam is still finishing an earlier epoch, the stream is
resynchronized at N, the first block boundary at or after the newest
consistent outside sequence. The outside packet itself is dropped.

At a resynchronization every beam ends its epoch after the last slot of its
window (head + 15), every slot of the window leaves as it is, and the beam
continues at N with epoch_start. A beam finishes its old epoch in the cycle
after the token of the last slot of that epoch is offered on pmt_slot_if. T
becomes N - 1, every reach N - 1, every outside record and every lost or
rejoin state is cleared, and every beam's timeout restarts. The packets that
a beam still sends for the block before N are LATE, but they count as
accepted for the timeout until the beam's head first moves (section 6),
because the resynchronization and not the beam put them behind the window. A
beam on its way to N is therefore not declared lost when the rest of that
block takes longer than beam_timeout. The first resynchronization after reset
creates the time base and ends no epoch. A beam that stays silent after a
resynchronization is declared lost by its timeout, so one dead beam never
prevents it. The event is counted (STREAM_RESYNC, on the beam of the packet
that completed the quorum) and logged with N.

Because every lost state is cleared, L is NUM_BEAMS again after a
resynchronization. When fewer than Q beams send, T therefore stays at N - 1
until the timeout declares the silent beams lost again, and packets more than
ROB_WINDOW after T are dropped as AHEAD until then.

10. Buffer pool
---------------

The pool has POOL_BUFFERS buffers of NUM_CHANNELS/8 words of 64 bits in one
ECC RAM. Word w of channel block k of buffer f lies at address
f x (NUM_CHANNELS/8) + 32k + w.

10.1 Ownership
~~~~~~~~~~~~~~

Every buffer has a held bit in flops. A header lookup that needs a buffer
takes the lowest-numbered buffer whose held bit is clear and sets the bit. The
bit is cleared only by one of the releases in the next table, and each held
buffer is released exactly once.

==========================================  ==========================================
Release                                     Cycle
==========================================  ==========================================
packet that took the buffer is not placed   its ``done`` (cases 1 to 6 and 8, bad
                                            frames)
pmt_nrm returns the buffer (free_valid)     the return, after the last read of the
                                            buffer by pmt_nrm, with or without zero-DM
queue entry dropped, second copy readable   the drop (section 10.4)
queue entry lost in both copies             the repair after the queue has drained
                                            past it (section 10.4)
reset                                       every buffer
==========================================  ==========================================

Between its take and its release a buffer is in exactly one place: the
packet being written, a pending placement, a window slot, the data queue, the
token register, or pmt_nrm (from the token until free_valid). A buffer lost
from the data queue in both copies is counted as in the data queue until its
repair. No RAM word names a buffer that is not held, so a damaged word can
neither lose a buffer nor hand one out twice.

The lowest clear bit is found by a pipelined search over the bitmap that
delivers one candidate and is restarted by every take. A buffer released in
cycle t can be taken by a header lookup from cycle t + 3 on, and a lookup at
least three cycles after the previous take sees every buffer released three
or more cycles earlier. A lookup sooner after a take finds no buffer. This
does not occur, because pmt_ing parses the headers of the next frame between
two packets.

A buffer is held by pmt_rob from the header lookup until its token is taken
on pmt_slot_if, and by pmt_nrm from then until free_valid names it. A return
of a buffer that pmt_nrm does not hold is ignored, counted (FREE_ERROR) and
logged. A buffer is therefore never reused before pmt_nrm has returned it.

Pool reads are answered two cycles after read_valid, with read_error set on a
double-bit error. Reads are accepted in every cycle.

10.2 Clear after reset
~~~~~~~~~~~~~~~~~~~~~~

After reset every ECC RAM of pmt_rob is written with zero data, one word per
cycle, in the cycles in which its write port is otherwise idle. Scrub ticks
are ignored by a RAM until its clear has finished, so the scrubber never reads
a word that was not written since reset. The clear times with an idle write
port are given in the next table.

============  ================================  ===========  ============
RAM           Words                             Full size    Reduced size
============  ================================  ===========  ============
pool          POOL_BUFFERS x NUM_CHANNELS / 8   69,632       2,176
queue         POOL_BUFFERS                      544          68
queue copy    POOL_BUFFERS                      544          68
============  ================================  ===========  ============

The pool is cleared in ascending address order, and a buffer is taken only
after the clear has passed its last word. Until then a packet whose lowest
free buffer is not yet cleared ends as an overrun (case 8 of section 6). In
the FIFOs a push during the clear writes at or behind the clear address, so a
pushed entry is never overwritten. Traffic is accepted from the first cycle
after reset.

10.3 Pool exhaustion
~~~~~~~~~~~~~~~~~~~~

pmt_nrm returns a buffer once its first pass has read it, so while its
spectrum port is stalled it holds none: it takes tokens until both halves of
its spectrum buffer are full and has returned their buffers by then. A
stalled input ring therefore leaves every held buffer in the window, the
queue or the packet being written.

A packet overruns when, at its header lookup, its slot holds no buffer and no
buffer can be taken (section 10.1). The first packet of every later spectrum
then overruns as well, and so does every other packet of a spectrum whose
first packet overran, until a buffer is released. Each overrun is counted
(OVERRUN) on the packet's beam and is not logged. A slot that no packet could
write leaves flagged without a buffer, in its place in the sequence. A slot
that took a buffer before the pool ran out keeps it, and its written channel
blocks leave as data. When pmt_nrm takes tokens again, each released buffer
serves the next packet that needs one, and overruns stop without any other
action. The pool keeps all POOL_BUFFERS buffers under any number of queue
errors.

10.4 Double-bit errors in the data queue
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

The data queue keeps a second copy of every entry's beam and buffer number in
its own ECC RAM (queue copy), written and read in step with the queue. A
queue entry read with a double-bit error is dropped at the head of the queue.
Its beam and buffer are taken from the copy, the buffer is released, and the
slot of the dropped entry leaves as a flagged slot without a buffer by the
rules of section 7.2. Its place in the sequence is kept, so the slot still
leaves exactly once and in order, and the data of no other slot is affected.
The error is reported on the scrub port as uncorrectable, counted
(QUEUE_ERROR, on the beam of the entry) and logged with info 1. A double-bit
error in the copy alone is reported on the scrub port and has no other
effect.

An error in both copies of one entry lies outside the single-fault model, but
it is recovered without a reset. The entry is dropped, reported on the scrub
port, counted (QUEUE_ERROR, beam 0) and logged with info 2. Its beam and
buffer are unknown, so its beam keeps counting one queued entry too many, and
until the repair it sends flagged tokens only while one of its own entries is
at the head of the queue. The buffer stays held. At the drop pmt_rob notes
the buffers then in the queue and the queued entries of each beam, and it
takes off each later entry that leaves the queue. Once every entry that was
behind the dropped one has left, the noted buffers and entries are exactly
those of the lost entries: the buffers are released, the entry count of their
beam is corrected, and the repair is logged (BUFFER_RECOVERED). A second
entry lost in both copies before the repair renews the note, and one repair
then recovers both. The slot of the lost entry leaves flagged in its place,
as for an error in one copy, so every slot of the beam still leaves exactly
once and in order, and its flagged tokens at most wait for the repair. The
other beams are not affected.

A drop waits until the count and log of the previous drop have been sent, so
no event is lost. Meanwhile the entry stays at the head, and tokens of other
beams that are already eligible may leave.

11. Counters and log
--------------------

The counter ids are given in the next table. All are counted per beam.

===  =============  ==============================================================
Id   Name           Event
===  =============  ==============================================================
0    WRITTEN        good packet written (case 7)
1    DUPLICATE      case 6
2    LATE           case 3
3    AHEAD          case 2
4    OUTSIDE        case 1
5    OVERRUN        case 8
6    REJOIN_DROP    cases 4 and 5
7    ABORTED        bad frame or wrong word count
8    SLOT_FLAGGED   token left with a channel block missing, with or without buffer
9    BEAM_LOST      beam declared lost
10   STREAM_RESYNC  resynchronization
11   FREE_ERROR     return of a buffer not held by pmt_nrm (beam 0)
12   LOG_DROPPED    log event not written (beam of the event)
13   QUEUE_ERROR    data queue entry dropped after a double-bit error (section 10.4)
===  =============  ==============================================================

Id 14 is not used.

The log codes are given in the next table, with the meaning of the 32-bit
info field.

====  ================  =============================================
Code  Name              Info
====  ================  =============================================
1     BEAM_LOST         head of the beam when declared lost
2     BEAM_AHEAD        sequence of the packet
3     STREAM_RESYNC     N, the first sequence of the new epoch
4     FREE_ERROR        buffer number (beam field 0)
5     BEAM_REJOIN       rejoin sequence R
6     QUEUE_ERROR       1 beam and buffer from the copy, 2 both lost
7     BUFFER_RECOVERED  buffers released by the repair (beam field 0)
====  ================  =============================================

BEAM_AHEAD is logged at the first AHEAD packet of a beam and again only after
the beam has had a WRITTEN packet. QUEUE_ERROR carries the beam of the dropped
queue entry, or 0 when both copies were lost.

Log events pass a four-entry FIFO. Every event is either written into the
FIFO or counted in LOG_DROPPED on its beam, and none is lost otherwise. The
sources behave as given in the next table.

================  ===============================================================
Event             When the FIFO is full
================  ===============================================================
FREE_ERROR        dropped in its cycle
QUEUE_ERROR       waits for room
BUFFER_RECOVERED  waits for room
decision          waits for room in a one-entry register (BEAM_AHEAD,
                  STREAM_RESYNC, BEAM_REJOIN)
BEAM_LOST         dropped, the loss itself is declared and counted
================  ===============================================================

A decision event that arrives while the register still holds an earlier one
is dropped, so the earlier event is kept. Events that meet take the FIFO in
the order FREE_ERROR, QUEUE_ERROR, BUFFER_RECOVERED, decision, BEAM_LOST. A
waiting event lets a BEAM_LOST event behind it through only while the FIFO is
full, so a stalled log never holds back a loss. Counter increments that wait
for the counter port are kept, the repeated FREE_ERROR and LOG_DROPPED
increments of beam 0 as counts of up to 65,535, so no increment is lost.

12. Requests that meet
----------------------

The outcomes where two requests meet on one slot or buffer are listed below.

- Two packets for one slot: packets never overlap on pmt_pkt_if. The second
  packet of a spectrum looks up the slot one cycle after its ``start``. If the
  first packet's buffer is still waiting to be placed in the slot, the lookup
  finds it there and writes into the same buffer.
- A release while a packet writes into its slot: the walk that moves the
  slot's buffer into the data queue stops the packet's writes in the same
  cycle. The block is not present, so pmt_nrm never reads the words already
  written, and the packet ends as LATE at ``done``.
- A window slide past slots whose buffers are still in the table: the slide
  is decided at ``done``. The walk then moves the passed buffers into the
  queue, one per cycle, the packet's own buffer is placed once its table
  entry is free, and the walk of that beam has priority until then. This takes
  at most 17 cycles, well inside the next packet.
- A buffer returned by pmt_nrm while held by pmt_rob: ignored and logged
  (section 10.1).
- A release and a take in one cycle: the take uses the candidate found
  before the release, and the released buffer can be taken three cycles
  later (section 10.1).
- A queue repair and an entry leaving the queue in one cycle: the repair
  happens only once every noted entry has left, so the leaving entry is
  one pushed after the drop and keeps its buffer.
- A pool read and a payload write of one buffer cannot meet, because pmt_nrm
  reads only buffers it holds and pmt_rob writes only buffers it holds.

13. Reset
---------

Reset empties the window and the queue, forgets the time base and every
epoch, and clears every held bit, including those of buffers lost in both
queue copies. The RAMs are then cleared (section 10.2). Tokens, reads and returns in flight are
abandoned, because pmt_nrm shares the reset. From the second cycle of reset no token is offered
and the packet interface is ignored. A packet whose ``start`` comes in the
first cycle after reset is handled normally.

14. Model checking
------------------

Two Murphi models are run by ``make model`` with rumur.

14.1 Protocol model
~~~~~~~~~~~~~~~~~~~

The protocol model (pmt_rob_protocol.m) has three beams, a window of two
slots, blocks of two spectra, max_jump of 3, quorum 2 in the form of
section 5, a sequence modulus of 16, a pool of two buffers and two epoch
marks per beam. Packets are committed in one step. It checks exactly-once
order per beam, buffer ownership and data, and that a window with no step
left to take has released everything behind it. The consumer checks that a
buffer holds the slot it is sent for and that it is sent in the epoch in
which it was written. Queue entries carry the parity of their epoch
(section 7.2). Ownership is the held bit of section 10.1, and the model
checks that a buffer is taken only while free, that a held buffer is in
exactly one place, and that every release clears a set bit. At most one queue
entry per run is read with a double-bit error, in the main copy or in both
copies (section 10.4). The model checks that the slot of the dropped entry
still leaves once, in order, and that the buffer of an entry lost in both
copies is released by the repair once the entries behind it have left.

The consumer of the model checks epoch_start on every slot. The first slot of
each epoch and every rejoin slot R (section 8) must carry it, and no other
slot may. A rejoin slot that a resynchronization places after the end of the
old epoch is never sent and is no longer owed. A lost beam starts a rejoin
only when a mark is free (section 7.4), and in cases 4 to 8 the window slides
before the rejoin starts (section 6).

A beam times out only while it is live (section 8). A rejoining beam is
returning from each accepted packet on, and because the model has no clock it
stops returning by a free rule, as a live beam times out. The outage of
section 5 is set when the last live beam times out and is cleared by a
resynchronization or by a packet that finds at least Q carrying beams. The
resynchronization check runs only when the packet's own beam belongs to the
group that is counted (section 9). For the time base after an outage of every
beam the model checks the following:

- while every beam is lost, a packet more than a window ahead of the reach
  of every other returning beam leaves T where it was;
- under the provisional rules, no packet of a beam of the second group is
  dropped as LATE;
- the second group resynchronizes the stream from packets within max_jump of
  T while at least one beam carries T, and it does so also with an outside
  record that was kept over a step of T, with a packet more than a window
  after T, and after a beam is live again.

The last item is written as four cover statements. A cover statement that is
never true within the bound fails the run.

Beams are a symmetric set, and every state is shifted so that the time base
lies in block zero. The search is bounded at a depth of 12 rules, because the
full space of three beams runs far past five minutes, and a rejoin started
with no free mark shows as an unmarked rejoin slot only after 12 rules
(section 14.3). The search runs on one thread. A search on several threads
does not expand a state again when it first reached it by a longer path, so
it misses states inside the bound, and its state count changes from run to
run.

The model leaves out channel blocks, bad frames, counters, the log, the commit
bank, the RAM clear, the search latency of section 10.1, and packets more
than three spectra from the time base except one far packet (half the
sequence space away), and it assumes that the consumer never lags the window
by more than one slot. It also simplifies the following rules:

- The model has no clock. Timeouts and the end of a return are free rules,
  so both marks of a beam can be in use after a few rules, where section 7.4
  needs slot tokens stalled for beam_timeout cycles. A live beam can also be
  declared lost right after a LATE packet that counts as accepted
  (section 6). The model therefore allows more losses than pmt_rob, and it
  does not check that rule.
- Q is 2 with three beams, so the provisional rules apply only with one
  carrying beam or none, and the second group needs one or two of its beams
  to agree. C then equals L, so the model does not tell C + 1 from L + 1.
- While every beam is lost the outage stays set, also after a packet that
  finds two returning beams, as in pmt_rob, which sets it in every such
  cycle. The outage therefore outlasts that packet once a beam is live.
- A token is offered and taken in one step. The cycles in which a mark is
  already free, or an old epoch already ended, while the token still waits
  for ready are not modeled.
- A rejoin whose slot R already holds a mark takes the second mark as well.
  Section 7.4 does not say whether a mark on the same slot is shared.
- A mark is free while the first slot of a new epoch waits to be sent. Only a
  beam that still finishes its old epoch holds its marks back.
- The check that no packet of the second group is LATE restates rank 1 of
  section 6, so in the model it can fail only when that rule is changed. The
  cover statements show that the rule has its effect.
- A resynchronization back by less than a window is reached after six rules,
  but a new entry that meets its own sequence number in the old epoch needs
  14 rules with the consumer at most one slot behind. The epoch check of the
  consumer therefore cannot fail within the bound of ``make model``
  (section 14.3).

14.2 Pipeline model
~~~~~~~~~~~~~~~~~~~

The pipeline model (pmt_rob_pipeline.m) has one beam, a window of two slots,
two channel blocks, two payload words per packet and a pool of two buffers.
One rule is one clock cycle, with the header lookup, payload writes, the
decision at ``done`` with the release of an unplaced buffer, the pending
placement, the walk, the emitter, pool returns, the two stages of the buffer
search and time base steps of other beams between packets. It checks that a
present block was fully written by its own packet, that payload never goes
into a buffer pmt_rob does not hold, that the walk never passes the head and
the emitter never passes the walk, that a pending placement resolves before
the next ``done``, and slot order. It leaves out other beams, resynchronization,
rejoin, ECC errors, the pipelined time base (section 5) and the second cycle
of the complete-head scan (section 7.1). Its search is not bounded and runs on
every hardware thread.

14.3 Results
~~~~~~~~~~~~

The runs of ``make model`` at commit f937103 are given in the next table.
They were measured on a machine shared with other jobs, at a load average of
10 to 12 on eight cores. The time limit of each run is 600 seconds.

==========  =========  ===========  ======  ===================================
Model       States     Rules fired  Time    Result
==========  =========  ===========  ======  ===================================
protocol    3,624,384  16,278,785   282 s   no error, the four cover statements
                                            true 15,223, 1,213, 9,012 and
                                            8,044 times
pipeline    581,621    3,635,830    14 s    no error
==========  =========  ===========  ======  ===================================

The cover statements are first true at a depth of 8 rules, except the one
with a kept outside record, which is first true at 9. Each rule that the
checks guard was verified by restoring its former form, or breaking it, in a
copy of the protocol model. The copies run with the same bound on one thread
and fail as given in the next table. A copy that fails a cover statement
completes its search, so it has no counterexample.

=======================================  ==================================  ==============
Rule restored or broken                  Failing check                       Counterexample
=======================================  ==================================  ==============
a packet of the second group that lies   LATE packet of the second group     6 rules
before its head is LATE (section 5)
a packet of the second group more than   cover statement with a packet more  none
a window after T is AHEAD (section 5)    than a window after T
the provisional rules hold only while    cover statement after a beam is     none
every beam is lost (section 5)           live again
only the counting beams resynchronize    all four cover statements           none
(section 9)
every outside record is cleared when T   cover statement with a kept         none
moves (section 5)                        outside record
one epoch mark, R marked only while no   rejoin slot without epoch_start     11 rules
earlier start is unsent (section 7.4)
a rejoin starts also with no free mark   rejoin slot without epoch_start     12 rules
(section 8)
every beam counts while all are lost     T moved by a beam ahead of the      10 rules
(section 5)                              returning beams
the repair releases no buffer            buffer lost in both copies held     6 rules
(section 10.4)                           outside a repair
queue entries without epoch parity       none within the bound               none
(section 7.2)
=======================================  ==================================  ==============

In the shortest counterexample of the first copy every beam is lost, none is
returning, and a packet behind its beam's head is dropped as LATE. In the
copy with one mark, a lost beam rejoins at a block boundary while the start
of the first resynchronization is still unsent, and its slot R leaves
without epoch_start.

The copy without epoch parity explores the same 3,624,384 states as the
model, so within 12 rules the parity never decides which token leaves. To
reach further, the double-bit error rules and the far packet were removed
from the model and from the copy, and both were searched to a depth of 14
rules. The copy then fails the epoch check of the consumer with a
counterexample of 14 rules, found after 7,973,500 states in 522 seconds.
After the first resynchronization every beam is lost, and one packet behind
its beam's head resynchronizes the stream back to N while the old windows
still hold N and N + 1. Every beam sends slot N of the old epoch. A beam then
writes slot N + 1 of the new epoch and slides past it, and the buffer leaves
as slot N + 1 of the old epoch. The model reduced in the same way finds no
error at that depth (8,050,534 states in 538 seconds). These two runs are not
part of ``make model``.

14.4 Counterexamples
~~~~~~~~~~~~~~~~~~~~

The counterexamples found while the models were first written are listed
below. Each changed this specification and has a directed scenario in the
unit testbench (section 15).

====  ==================================================================  ================================
No.   Counterexample                                                      Rule now
====  ==================================================================  ================================
M1    A resynchronization right after the first one replaced the          The epoch start after a jump is
      unsent epoch start of the first, so slot N left unmarked and the    kept apart from the rejoin mark
      consumer saw a first slot without epoch_start                       (section 7.4)
M2    A silent beam's reach aged past half the sequence space and         reach raised to head - 1
      counted for the quorum of a later sequence                          (section 5)
M3    A bad frame left partial words in an absent block of a shared       The region is rewritten from
      buffer, and the next packet for that block was taken as a           word 0 by the next packet and
      continuation                                                        absent blocks are never read
====  ==================================================================  ================================

Two decisions were taken while the pipeline model was written, and the model
confirms them. A slide decided at ``done`` can need the table entry of a slot
the walk has not yet moved out, so the packet buffer waits as a pending
placement, the lookup of the next packet sees it, and the walk of its beam has
priority. A lookup that shares a buffer meets the walk of the same entry only
when the packet is late, so no bypass is needed there.

15. Verification
----------------

The unit testbench drives pmt_pkt_if, acts as pmt_nrm with random or stalled
ready, reads every present block and checks its words, returns each buffer,
and compares every token and every counter with a model written from this
specification. The scenarios are listed in the next table. Each runs at the
reduced size, and those marked T also at the throughput size, which has four
channel blocks per spectrum.

================  ===================================================================================
Scenario          Content
================  ===================================================================================
basic             sync, swaps inside the window, duplicates (T)
dr1               one lost packet of spectrum 100, then spectra 116 and 132 intact, slow consumer (T)
burst             bursts of 17, 64 and 65 spectra on one beam and on every beam, across a block boundary (T)
silent            a beam silent past its timeout, lost, rejoining at a block boundary
jump              every beam jumps by 90 (slide) and by 500 (resynchronization)
wrap              sequence wrap inside a 30-spectrum burst and a 70-spectrum jump
overrun           pool exhausted by a stalled consumer, overruns, recovery (T)
hijack            one beam 64 ahead of the others (review case 1)
outage            outage with a dead beam, then a restart at sequence 0 (review case 2)
model             M1 and M3, and a slide past slots that still hold buffers (T)
commit            bank switch at a block with a new epoch, one commit_passed pulse
commit_passed     commit with a new epoch at a block every beam has passed, two beams at its end and two
                  within it, no commit_passed until the two have sent the next block's first slot
reset             reset in the middle of a packet, a packet in the first cycle after it
ecc               double-bit errors in five queue entries in turn and in the queue copy alone, then a
                  pool exhausted by a stalled consumer
ecc_both          double-bit errors in both copies of a queue entry, then its beam silent
log_stall         the outage scenario with the log port stalled until its end
quorum            quorum 2, 3 and 4 with all but quorum - 1 beams silent past a timeout of 3,000 cycles,
                  then a jump of the live beams to a new epoch and a rejoin of the silent beams
free_error        a return of a buffer that pmt_nrm does not hold, then a pool exhausted by a stalled
                  consumer
lost_ahead        beams 1 to 3 lost, beam 2 back 24, 56 and 100 ahead of beam 0, its packets AHEAD
lost_quorum       quorum 3 and 4 with two and three beams AHEAD until the others are lost, then T
                  moves to their reach and the next packet is written
lost_outside      outside packets of lost beams while beam 0 is live, then of one beam once every
                  beam is lost
lost_bridge       beams 2 and 3 lost, outside packets of beams 0 and 1 200 apart with max_jump 128
                  and of beam 2 between them, no resynchronization until beam 0 comes within 1 of
                  beam 1
window_step       beam 3 lost, reaches T + 3, T + 9 and T + 14, a packet 17 past the second-newest
                  reach that leaves T, then packets 16 and 17 past T
rejoin_counts     beam 3 lost, its packets in cases 4 and 5 and at R leave T, and the next packet
                  counts it
outage_slip       outage of every beam, beams 0, 1 and 3 back at 43, beam 2 back 50 ahead at quorum 2
                  and 28 and 56 ahead at quorum 3, beam 2 outside once at quorum 3 and AHEAD after,
                  the others written from R
returning_silent  outage of every beam, beam 0 back and silent before R, beam 1 back 40 ahead and
                  outside until beam 0 stops returning, then T moved by beam 1 and beams 1 to 3
                  written
outage_first      outage of every beam, beam 2 back first 50 ahead sets T, beams 0 and 1 outside behind
                  its head resynchronize the stream, the same with beam 2 back 36 ahead at a block
                  boundary and live at once, then one beam back alone moves the stream on
slipped_first     quorum 2, 3 and 4 with max_jump 128 and a timeout of 4,000 cycles, outage of every
                  beam, beam 1 back first 35 ahead, the other beams resynchronize the stream and must
                  have the last 32 of their 64 spectra written, then at quorum 2 and 3 beam 1 back
                  first 40 behind, the others outside, resynchronize and write the last 32 of 96,
                  beam 1 LATE
rejoin_mark       first resynchronization at N from outside packets, slot N empty, N + 1 to N + 15
                  sent, outage of every beam, every beam back at N + 20 with epoch_start at N + 32
marks_busy        slot tokens stalled, beam 0 lost again after two rejoins or after one rejoin with
                  the start at N waiting behind a token of beam 1, no rejoin until tokens flow, then
                  the same with the start at N offered, and beam 0 rejoins at once
probe_*           13 time-base probes after an outage of every beam (PROBE_SCENARIOS), each checking
                  its own counts, beam status, token order, epoch starts and pool without the model
================  ===================================================================================

The probe slip_past_jump fails and is listed as a known issue, because the
design follows a rule that loses data there. Its slipped beam comes back
first 75 ahead, past max_jump of the old time base, and resynchronizes the
stream alone, so the three beams that come back on the old timeline are LATE
for the 85 spectra up to its block boundary.

The ecc scenario flips two bits of a queue RAM word while the consumer is
stalled, by hierarchical writes into the RAM wrappers. It checks that the
slot of the queue entry leaves flagged and every other slot with its own
data, each exactly once, and the QUEUE_ERROR counts. It repeats the error on
five entries and then exhausts the pool, and the OVERRUN counts show that all
POOL_BUFFERS buffers are in use again. The
ecc_both scenario also flips the word of the queue copy, so the beam and
buffer of the entry are unknown, and then silences that beam, so that only
the repair lets its slots leave. It checks that the pool is whole again
afterwards. The log_stall scenario checks that the entries written and the
LOG_DROPPED counts add up to the BEAM_LOST and STREAM_RESYNC events of the
model, with at least one drop. The testbench waits for the pool clear
after reset before its first packet in every scenario, because the model does
not follow the clear.

At the ``done`` of every packet the testbench passes the token then on
offer to the model, also while ready is low, and the model frees the epoch
marks of that slot and of every slot already taken. The testbench also
passes the first cycle of every offer, from which the model ends an old
epoch one cycle later. marks_busy keeps the slot tokens stalled at its
rejoin decisions, so the token on offer is fixed and checked by the
scenario.

M2 needs 2^31 spectra and is covered by the protocol model only. The bound
checker asserts exactly-once order per beam on every token, the token
handshake, the packet order from pmt_ing, that the data queue is never pushed
while full, that the log FIFO refuses only FREE_ERROR and BEAM_LOST events,
and buffer ownership: a buffer is taken only while free, every release clears
a set held bit, and every held buffer is in exactly one of the places of
section 10.1. It also asserts that T moves exactly when the quorum in force
has reached the packet, and that a commit with commit_new_epoch sets
epoch_start on the first slot of each beam at a block boundary with the new
bank.

For the time base and the epoch marks, the bound checker keeps its own
provisional state, outside records and two marks per beam, built from the
packet decisions and the tokens offered. It asserts that a good packet is an
outside packet exactly in the cases of section 9, and that a
resynchronization happens exactly when enough beams agree and no beam still
finishes an old epoch, with the N of section 9. A record cleared against the
rule of section 5 therefore shows as a missing or an extra
resynchronization. Every marked slot must carry epoch_start, no token may
pass a mark, every epoch_start needs a mark, a resynchronization or a commit
as its cause, and a lost beam must rejoin exactly when a mark is free. No
beam may be declared lost less than beam_timeout cycles after its last
accepted packet, LATE packets included while its head has not moved since
the last resynchronization. A late declaration is not checked.
