.. =============================================================================
.. coincidence.rst : coincidence veto and trigger messages of pmt_coi
.. =============================================================================

Coincidence veto and trigger (pmt_coi)
======================================

pmt_coi sits between clustering (pmt_cnd) and the host ring (pmt_dma). It counts, for small cells
of time and trial over the last four blocks, how many beams saw an above-threshold event. It holds
the records of each beam-block until enough beams have finished that block, then reads the count
of each record's peak cell, vetoes the record when the count is too high, and sends a trigger
message to the beamformer for every offered cluster that passes the veto and the per-beam holdoff.
Every record still goes to the host ring, vetoed or not, paced by credits from pmt_dma. The unit never
stalls the search, and the trigger port never stalls the unit.

The unit is built when pmt_top has ENABLE_COINCIDENCE = 1 (section 9).

1. Ports
--------

The ports of pmt_coi are listed below. All run on the core clock with the active-high synchronous
reset.

===================== =========================== ==================================================
Port                  Type                        Use
===================== =========================== ==================================================
cfg_output            cfg_output_t                veto_beams, decide_deadline, trigger_holdoff, bins
beam_lost             logic [NUM_BEAMS-1:0]       from pmt_rob: the beam is declared lost
beam_ahead            logic [NUM_BEAMS-1:0]       from pmt_rob: the beam runs more than a window ahead
record_in             pmt_record_if.sink          records from pmt_cnd, with their chain number
record_in.credit      logic [1:0]                 out: always 0, because clustering is not paced
offer                 pmt_offer_if.sink           offers, event marks and block_done from pmt_cnd
record_out            pmt_record_if.source        records towards pmt_dma
record_out.credit     logic [1:0]                 in: credits returned by pmt_dma (section 5)
m_axis_trigger_*      flat AXI4-Stream manager    trigger messages (section 6)
count, log, scrub     unit interfaces             counters, error log, scrub pacing and ECC reports
log_dropped           logic [1:0]                 log entries not queued in the cycle (section 7)
===================== =========================== ==================================================

Records and offers are taken in every cycle outside reset and the map clear (section 8). Because
pmt_cnd pushes a record and its offer into its two output queues in the same cycle, they arrive in
the same cycle, and the offer carries nothing that the record lacks. pmt_coi therefore builds the
trigger message from the record, whose TRIGGERED flag marks an offer, and checks each offer against
its record with an assertion. Records leave towards pmt_dma on credit (section 5).

2. Event map
------------

2.1 Cells
~~~~~~~~~

The map has 4 block slots x 8 time bins x 64 trial bins = 2,048 words (MAP_WORDS), at every build
size. Two fields of the OUT_COINCIDENCE_BINS register set the cell size:

- time_shift n (0 to 3): a time bin is 2^(n+2) spectra (4, 8, 16 or 32), so a block has 8 >> n bins,
- trial_shift m (0 to 15): a trial bin is 2^m' trials, where m' = max(m, log2(NUM_FINE_TRIALS) - 6),
  which is 4 at full size and 1 at reduced size.

For a spectrum sequence s and a fine trial t, the block is B = s >> 5 and the cell address is

::

  slot       = B mod 4
  time_bin   = (s mod 32) >> (n + 2)          0 to 7
  trial_bin  = (t >> m') mod 64               0 to 63
  address    = 512 slot + 64 time_bin + trial_bin

Each word holds a beam mask (bit b for beam b), the block number B it belongs to (27 bits), a
USED bit and a DAMAGED bit. A word with USED clear, or whose block differs from the block looked up,
holds nothing for that block. Slots are therefore never cleared while running: a word is taken over
by the first event of a newer block that lands on it. Block numbers compare in serial arithmetic
over 27 bits, so a word that no event has touched for 2^26 blocks (3.3 days) or more can look newer
than a new block. Such a word makes a mark be discarded or a record get COUNT_UNKNOWN (sections 2.2
and 3.3) until an event of a block that looks newer takes it over. This is accepted.

2.2 Entering an event mark
~~~~~~~~~~~~~~~~~~~~~~~~~~

Every event mark (beam b, sequence s, trial t) from pmt_cnd is entered in the cycle order of
arrival, including the marks of a beam that runs ahead. beam_ahead describes pmt_rob's window at
the present cycle, while a mark leaves clustering a block or more after its data passed pmt_rob, so
a discard keyed to it would depend on pipeline timing. The word W at the mark's address is read and
replaced as follows.

================================================ ==============================================
Word read (first row that applies)               Word written
================================================ ==============================================
double-bit error                                 USED 1, DAMAGED 1, block B, mask with bit b only
USED 0                                           USED 1, DAMAGED 0, block B, mask with bit b only
block W = B                                      W with bit b set (DAMAGED kept)
block W older than B (d(B, W) > 0)               USED 1, DAMAGED 0, block B, mask with bit b only
block W newer than B (d(B, W) < 0)               not written, the mark is discarded
================================================ ==============================================

A single-bit error is corrected before use. Marks never wait, and the map takes one per cycle.
The clear after reset (section 8) writes every word with USED 0.

3. Decision
-----------

3.1 Beam-blocks
~~~~~~~~~~~~~~~

pmt_cnd handles one beam-block at a time. The records that arrive after a block_done (or after
reset) and up to the next block_done all belong to the beam-block (done_beam, done_block) of that
next block_done. They include the records released at an epoch start of that beam. pmt_coi keeps
them in a record queue of HOLD_DEPTH = 64 x NUM_BEAMS entries (2,048 at full size, 256 at reduced
size), and queues one descriptor per beam-block in a beam-block queue of 2 x NUM_BEAMS entries. A
beam-block with no record still gets a descriptor. The first two descriptors of the queue are held in
registers and the rest in a SECDED RAM with a scrub port of 2 x NUM_BEAMS - 2 words, filled and read
in queue order from address 0. A RAM word holds the core cycle count since reset at the block_done in
bits 31:0 and the block in bits 58:32. The beam and the record count of every descriptor are held in
flops beside the RAM.

The beam-block queue never overflows. Once fewer than 2 entries are free, rule 4 of section 3.2
forces the decisions, and the records of the beam-block being sent go without credit. Those records
(at most 16) are judged at the latest in the cycles without marks that end the beam-block which
clustering is processing, so the next head leaves the queue before that beam-block's block_done
arrives (Detection, section 4.5).

For each beam c, pmt_coi keeps the block of the last block_done of c since reset. Beam c has reached
block B when it has had a block_done since reset and that block is B or up to 15 blocks newer
(0 <= d(last, B) <= 15 in serial arithmetic over 27 bits). The limit keeps a jump of the stream to an
older block from counting as reached.

3.2 Decision rule
~~~~~~~~~~~~~~~~~

Beam-blocks are decided one at a time, in the order of their block_done. The beam-block (b, B) at the
head of the queue is decided in the first cycle in which one of these holds, and the first rule
that holds names the reason:

1. every beam c has beam_lost[c] set, or beam_ahead[c] set, or has reached B (COMPLETE),
2. the beam-block decided most recently by rule 1, 3 or 4 has block B or a block up to 15 blocks
   newer than B (LATE),
3. decide_deadline cycles or more have passed since the block_done of (b, B) (DEADLINE),
4. the record queue has fewer than 64 free entries, or the beam-block queue fewer than 2, or the
   descriptor of (b, B) was read from the beam-block queue RAM with a double-bit error (FORCED).

The rules are evaluated on registered state, so a beam-block is decided two cycles after a rule
first holds. Rule 2 decides at once a beam-block that finishes after its block was decided. Rule 3
measures the deadline from the beam-block's own block_done. Because beam-blocks are decided in
order, the first beam-block of a block reaches the head no later than the others, so its deadline
also ends the wait for the rest of that block through rule 2. A beam-block that waits holds every
later beam-block, of every beam, behind it. The deadline should not exceed two block periods, so
that the cells of a waiting block are not taken over by newer blocks (section 3.3).

Once decided, the records of the beam-block are decided one per cycle in their order of arrival,
after one cycle for the beam-block itself, and they leave towards pmt_dma in that order, as fast as
credits allow (section 5). Records therefore stay in peak-time order per beam.

3.3 Veto of a record
~~~~~~~~~~~~~~~~~~~~

For each record, the word W at the cell of (peak_seq, peak_trial) is read. The read sees every mark
that arrived at pmt_coi before the cycle in which the cell is read. With P = peak_seq >> 5, the
outcome is the first row of the next table that applies.

=============================================== ================== =================== ==========
Word read                                       coincidence_count  COUNT_UNKNOWN flag  Counter
=============================================== ================== =================== ==========
double-bit error, or block W = P and DAMAGED 1  0                  1                   map_errors
USED 0                                          0                  0                   --
block W newer than P (d(W, P) > 0)              0                  1                   map_stale
block W = P                                     beams in the mask  0                   --
block W older than P                            0                  0                   --
=============================================== ================== =================== ==========

The record is vetoed, with flag VETOED set, when COUNT_UNKNOWN is 0 and coincidence_count is greater
than veto_beams. A record with COUNT_UNKNOWN set is never vetoed and never triggers, so a damaged
cell cannot let a vetoable event trigger.

3.4 Trigger
~~~~~~~~~~~

A record that arrives with TRIGGERED set (clustering found its peak S/N at or above the
trigger_threshold of its bank) is a trigger candidate. Every record is either judged on its own or
suppressed by its chain (section 3.5). Each beam b keeps the peak_seq of the last message queued
for it, and no such peak after reset. For a candidate of beam b with peak p that is judged on its
own, the steps are taken in this order:

1. vetoed or COUNT_UNKNOWN: no message;
2. held off, when beam b has a last peak q and 0 <= d(p, q) < trigger_holdoff (in spectra): no
   message, counted in triggers_held_off;
3. otherwise the message takes the next message sequence number, then:

   - the message queue holds four messages: the message is dropped, counted in triggers_dropped,
   - otherwise it is queued, and q becomes p.

A suppressed candidate gets no message and is counted in triggers_held_off, also when it is vetoed
or has COUNT_UNKNOWN, so such a record counts twice. The record leaves with
TRIGGERED set only when its message was queued, and with TRIGGERED clear in every other case. A
dropped message does not start a holdoff. trigger_holdoff = 0 turns the holdoff off. The message
sequence number counts every message that reached step 3 since reset, modulo 2^16, so a gap in the
numbers seen by the beamformer shows dropped messages.

3.5 Chains
~~~~~~~~~~

An event that lasts past the block after its peak leaves clustering as a head record followed by
continuation records (Detection, section 4.6). The tail of an interference burst is often marked
by its strongest beam alone, because that beam's wide boxes reach furthest past the burst, so the
tail cannot be judged by its own count. A real pulse, on the other hand, must get its message with
the head and not again with its tail. pmt_coi therefore keeps the outcome of each chain and judges
a continuation against it.

The chain table holds CHAIN_ENTRIES = 64 entries per beam. Chain n of beam b uses entry n mod 64 of
beam b, and the entry holds the fields below.

=========  =====  ===========================================================================
Field      Width  Content
=========  =====  ===========================================================================
valid      1      the entry was written since reset
tag        10     n >> 6
settled    1      the last record of the chain that was not suppressed was vetoed, had
                  COUNT_UNKNOWN or an entry error, had its message queued, or was held
                  off in step 2 of section 3.4
snr        16 s   peak S/N of the last record of the chain that was not suppressed
end_seq    32     end_seq of the last record of the chain
=========  =====  ===========================================================================

The chain number n of a record is its own record_sequence for a head (CONTINUATION clear) and the
chain field that came with it for a continuation. The entry E of (b, n) is available when it was
read without a double-bit error, has valid set and has tag n >> 6. An available entry suppresses a
continuation when E.settled is 1, d(peak_seq, E.end_seq) <= 64 and snr <= E.snr. The record is
handled by the first row of the next table that applies.

======================================  =================  ==================  ==============
Record                                  Trigger            Entry of (b, n)     Counter
======================================  =================  ==================  ==============
head                                    judged on its own  written             --
continuation, double-bit error in E     no message         written, settled 1  chain_errors
continuation, E not available           judged on its own  written             chains_missing
continuation, E suppresses it           suppressed         end_seq moved       --
continuation, any other                 judged on its own  written             --
======================================  =================  ==================  ==============

An entry is written with valid 1, tag n >> 6, snr and end_seq of the record, and settled as defined
above. A suppressed continuation writes only its own end_seq into the entry and keeps settled and
snr, so the span follows the tail of the event. A continuation judged on its own becomes the
reference of its chain, so a tail that crosses the threshold after a weak head triggers once, and
a later tail of that pulse is suppressed against it. A continuation whose entry had a double-bit
error counts in chain_errors only, also when it is a candidate. Comparisons of snr are signed, and
64 is the widest box (MAX_BOX_WIDTH). Every record sees the entries written by all records judged
before it, and a record lost to a double-bit error (section 7) writes nothing.

Decisions of one beam come in block order, and records of a beam-block in release order, so a head
is judged before its continuations. A continuation that pmt_cnd did not offer is handled like any
other, so the chain state passes through it. The entry of chain n is replaced only by a record of
chain n + 64 of its beam, whose head is released 64 records of the beam after the head of chain n. An entry is missing when that
happened while the chain still lives, after a record-queue error, or when the head was released
before a reset, and the continuation is then judged on its own and counted in chains_missing. A
chain that lasts for more than 64 records of its beam (a long smear beside other events) therefore
loses its entry and its tail is judged on its own.

A record with COUNT_UNKNOWN, and a continuation whose entry had a double-bit error, never trigger,
and they leave a settled entry, so the weaker part of their tail is suppressed as after a veto.

3.6 Record fields
~~~~~~~~~~~~~~~~~

pmt_coi changes only coincidence_count and flag bits 1 (VETOED), 2 (TRIGGERED) and 6
(COUNT_UNKNOWN) of a record, and passes every other field unchanged. Every record goes on to pmt_dma,
except one lost to a double-bit error in the record queue or in its descriptor (section 7).

4. Registers
------------

The unit reads the settings below from the OUT registers. They apply at once; a change while
records wait for a decision applies to the decisions made after it.

==================== ============================ ============================================
Register             Field                        Use
==================== ============================ ============================================
OUT_VETO_BEAMS       veto_beams                   a record is vetoed above this many beams
OUT_DECIDE_DEADLINE  decide_deadline              rule 3 of section 3.2, in core cycles
OUT_TRIGGER_HOLDOFF  trigger_holdoff              holdoff per beam, in spectra
OUT_COINCIDENCE_BINS time_shift, trial_shift      cell size, section 2.1
==================== ============================ ============================================

5. Output and timing
--------------------

pmt_coi sends a record to pmt_dma only against a credit, so that a burst of decided records waits in
the record queue instead of overflowing the record FIFO of pmt_dma. After reset it holds one credit
for each place of that FIFO (Host ring, section 3). A record spends one credit when it is taken for
its map read, and record_out.credit returns the credits that pmt_dma gives back, one cycle after
the FIFO freed them. A record that finds no credit waits, and
the beam-blocks and records behind it wait with it, while records, offers, marks and block_done
keep being taken. While the host takes every write, the FIFO drains at one record per two cycles
and no record is lost.

A record goes without credit in two cases, so that a stalled host never holds the search and holds
the triggers only for a bounded time:

- the record queue has fewer than 64 free entries, or the beam-block queue fewer than 2, as in
  rule 4 of section 3.2,
- the record has waited CREDIT_WAIT = 1,024 cycles for a credit.

pmt_dma drops such a record when its FIFO is full and returns its credit all the same, so the count
of credits can fall below zero, down to -7, and recovers as the host takes writes. A record
lost this way counts in DROP_FIFO_FULL of pmt_dma and in the drop_count of its beam's next written
record, and pmt_coi neither counts nor logs it. Its trigger message is sent as usual. A host that
stops taking writes therefore delays a trigger by at most CREDIT_WAIT cycles for each record ahead
of it in the record queue.

After the beam-block is decided, its item takes one cycle and its records follow one per cycle
while credits last. Each record is read from the record queue, its cell is read from the map in a cycle in which no mark
takes the map's read port, and it is judged four cycles later. Its record then goes to pmt_dma and
its message into the message queue in the same cycle, and TVALID rises in the next cycle when the
queue was empty. Because pmt_coi registers records, offers, marks and block_done as they arrive, the
first record's message shows TVALID 11 cycles after the block_done
that completes rule 1 for its block, plus one cycle for each earlier record of its beam-block and
for each cycle in which a mark holds the read port or no credit is held.

The trigger latency from the packet that completes a pulse is dominated by the wait for the block
after the peak's block, in which the cluster closes, and for every beam to finish that block.

6. Trigger message
------------------

A message is four 64-bit beats on the trigger stream, the last with TLAST. Beats follow the AMBA
AXI4-Stream protocol: TVALID stays high, and TDATA and TLAST stay unchanged, until the beat is
taken. There is no TKEEP, and every byte is valid. The beats are laid out below. Sequences are
spectrum sequence numbers, and every time is at the band's low edge unless stated.

==== ======= ==================== ==============================================================
Beat Bits    Field                Content
==== ======= ==================== ==============================================================
0    15:0    message_sequence     message sequence number (section 3.4)
0    23:16   beam                 beam
0    31:24   format               0x01
0    63:32   peak_seq             spectrum sequence of the peak
1    15:0    peak_trial           fine trial of the peak
1    31:16   snr                  peak S/N, signed, 7 fraction bits
1    39:32   width_index          boxcar width index of the peak (0 = 1 sample)
1    47:40   flags                flags of the record as it leaves (TRIGGERED set)
1    63:48   coincidence_count    beams in the peak cell
2    31:0    start_seq            first spectrum of the cluster
2    63:32   end_seq              last spectrum of the cluster
3    31:0    dump_start_seq       start_seq - 2 x trial_last, modulo 2^32
3    47:32   sweep                2 x peak_trial, modulo 2^16
3    63:48   record_sequence      record_sequence of the record, to find it in the host ring
==== ======= ==================== ==============================================================

With the delay tables of the table generator, fine trial j sweeps 2j samples across the band, so
the pulse reaches the top of the band sweep spectra before peak_seq, and a voltage dump from
dump_start_seq to end_seq covers the whole cluster at every frequency. The block of the peak is
peak_seq >> 5.

Messages leave in the order of their records. The queue holds four messages, and a full queue drops
new messages (section 3.4), so backpressure on TREADY never reaches the search.

7. Errors, counters and log
---------------------------

The map, the record queue, the RAM part of the beam-block queue and the chain table are SECDED RAMs
with a scrub port. Single-bit errors are corrected and reported on the scrub port. Double-bit errors
are handled as follows and are reported on the scrub port as well.

- Map read for a mark: the word is rewritten as DAMAGED (section 2.2) and a map_mark entry is
  logged.
- Map read for a record: the record gets COUNT_UNKNOWN (section 3.3) and a map_read entry is logged.
  A record whose cell holds a DAMAGED word of its block is treated the same way, so it logs a
  map_read entry as well, although the damage was logged once by its map_mark entry.
- Record queue: the record is not sent, its trigger is not sent, it counts in records_lost under the
  beam of its beam-block, and a record_lost entry is logged.
- Beam-block queue: the block and the block_done time of the beam-block are unknown, so it is decided
  by rule 4 as soon as it is at the head of the queue, counted in blocks_forced, and the beam-block
  decided most recently (rule 2) is left unchanged. Every record of the beam-block is then lost as for
  a record queue error. Its beam and record count are held outside the RAM, so later beam-blocks are
  decided and sent as usual. A beam-block without records is reported on the scrub port only.
- Chain table read for a continuation: the continuation gets no message, its entry is rewritten
  (section 3.5), it counts in chain_errors, and a chain_read entry is logged. A head or a record
  judged on its own rewrites its entry without using it, so an error in that read is reported on
  the scrub port only. The entry belongs to one beam, so the error stays inside that beam.

The scrub port carries, in each cycle, the number of single-bit corrections and the number of
double-bit detections that the unit's RAMs found in the cycle before, by reads and by scrub steps
alike. Several RAMs that report in one cycle are therefore all counted in ECC_CORRECTED and
ECC_UNCORRECTABLE.

The counters of pmt_coi (unit 9) are listed below, each per beam.

==  =================  ==========================================================================
Id  Counter            Counts
==  =================  ==========================================================================
0   records_vetoed     records that left with VETOED set
1   triggers_sent      messages whose last beat was taken on the trigger stream
2   triggers_held_off  candidates held off in step 2 or suppressed by their chain (section 3.4)
3   triggers_dropped   messages dropped on a full queue
4   map_errors         records with COUNT_UNKNOWN from a double-bit error or a DAMAGED word
5   map_stale          records with COUNT_UNKNOWN because their cell was taken by a newer block
6   records_lost       records lost to a double-bit error in the record queue or a descriptor
7   blocks_late        beam-blocks decided by rule 2 (LATE)
8   blocks_deadline    beam-blocks decided by rule 3 (DEADLINE)
9   blocks_forced      beam-blocks decided by rule 4 (FORCED)
10  chain_errors       continuations whose chain entry had a double-bit error
11  chains_missing     continuations judged on their own because their chain entry was missing
==  =================  ==========================================================================

The log codes are listed next. The beam field holds the beam, bits 15:0 of the info field hold bits
15:0 of the block, and bits 31:16 are given in the table. A log entry waits in a queue of four
entries. When a map_mark entry and a decision's entry meet, the map_mark entry is queued first and
the other waits in a one-entry register. A record with both a map_read and a chain_read entry
offers only the map_read entry. An entry that finds the queue full or the register taken, and the
chain_read entry of such a record, are not logged, because marks never wait. Their counters and
scrub reports still count, and every entry not logged is reported on log_dropped in its cycle and
counted by the register block in LOG_OVERFLOW as a dropped log entry.

====  =================  ===============================================================
Code  Name               Info bits 31:16
====  =================  ===============================================================
0x01  map_read           map address of the record's cell
0x02  map_mark           map address of the mark's cell
0x03  record_lost        0
0x04  chain_read         chain number of the continuation
====  =================  ===============================================================

For map_read, chain_read and map_mark the block is that of the record's peak or of the mark, and for
record_lost the block of the beam-block, or 0 when its descriptor had a double-bit error.

8. Reset
--------

A core reset empties the record and beam-block queues, the message queue and every pipeline,
forgets the last block of every beam, the decided block, every holdoff and every chain, restores
its credits, and restarts the message sequence at 0. Records, offers and messages in flight are lost. The core reset is also ARESETn of the trigger stream, so
TVALID is low from the first cycle of reset, even in the middle of a message. The receiver is reset
with the core, so it discards a message cut short this way. After reset the stream starts with
beat 0 of a new message.

After reset, pmt_coi writes every word of the map, of the record queue, of the beam-block queue
RAM and of the chain table once, one word of each per cycle, which takes 2,048 cycles (MAP_WORDS).
Every chain entry is written with valid 0. Records and offers are
not taken until then. No mark or block_done can arrive in that time, because pmt_cnd cannot finish
a beam-block within 2,048 cycles of reset, and an assertion checks it.

9. Build without the coincidence unit
-------------------------------------

With ENABLE_COINCIDENCE = 0, records go from pmt_cnd to pmt_dma unchanged, with coincidence_count 0
and TRIGGERED as set by clustering. Clustering does not use the credits of pmt_dma, so a burst of
more records than the record FIFO holds can be dropped as FIFO_FULL (Host ring, section 3). Offers
are taken and dropped, marks and block_done are ignored,
the trigger port keeps TVALID low, and the counters and log of unit 9 never count. The chain field
beside each record is not used. BUILD bit 24
reads 0, and OUT_COINCIDENCE_BINS still reads and writes.
