Detection: boxcars and clustering
=================================

Detection turns the fine-trial series of stage 2 into candidate records in two units. pmt_box keeps
the last 64 samples of every trial of every beam, forms boxcar sums of 1, 2, 4, 8, 16, 32 and 64
samples with running sums, and divides each by the noise the trial's running baseline and variance
predict for the valid channels it holds. It sends the best width of every trial and sample to
pmt_cnd. pmt_cnd thresholds these results, groups nearby events of one beam into clusters, and
releases one record per cluster, in peak-time order per beam, with a trigger offer for the bright
ones.

Results leave pmt_box in the order the fine samples arrive: beam-block by beam-block, trials
0 to NUM_FINE_TRIALS - 1 ascending, samples 0 to 31 within a trial. pmt_cnd depends on this order.
Beam-blocks of one beam arrive in block order.

1. Notation
-----------

The rules below use integer arithmetic only. Every value is an exact integer unless a width is
stated, and the results fit the stated widths. The functions used are listed next.

::

  y >>> n          floor(y / 2^n), arithmetic shift of a signed value
  rnd(y, n)        (y + 2^(n-1)) >>> n              round half up, n >= 1
  clamp(y, lo, hi) min(max(y, lo), hi)
  NC               NUM_CHANNELS
  LC               log2(NUM_CHANNELS)                 10 at full size, 8 at reduced size
  NT               NUM_FINE_TRIALS
  w(i)             2^i, the width of box index i      i = 0 .. 6
  seq(B, s)        32 * B + s, the spectrum sequence of sample s of block B, modulo 2^32

Sequence numbers compare in serial arithmetic. For two sequences a and b, d(a, b) is (a - b)
modulo 2^32 read as a signed 32-bit number, and a precedes b when d(a, b) < 0.

2. Ports and configuration
--------------------------

Both units run on the core clock with the active-high synchronous reset. Their ports are listed in
the next table.

===============  ==============================  =====================================================
Unit             Port                            Use
===============  ==============================  =====================================================
pmt_box          cfg_search[2]                   search settings, bank chosen by the sample's bank bit
pmt_box          fine (pmt_fine_if.sink)         fine samples from stage 2
pmt_box          box (pmt_box_if.source)         best box per trial and sample
pmt_box          count, log, scrub               counters, error log, scrub pacing and ECC reports
pmt_box          cleared (out)                   the RAM clear after reset has ended (section 6)
pmt_cnd          cfg_search[2]                   search settings, bank chosen by the result's bank bit
pmt_cnd          box (pmt_box_if.sink)           box results
pmt_cnd          record (pmt_record_if.source)   candidate records with their chain number (4.6)
pmt_cnd          offer (pmt_offer_if.source)     trigger offers, event marks, end of beam-block
pmt_cnd          count, log, scrub               counters, error log, scrub pacing and ECC reports
pmt_cnd          cleared (out)                   the RAM clear after reset has ended (section 6)
pmt_cnd          block_retired, retired_beam,    end of a beam-block and its bank, to the register
                 retired_bank (out)              block (section 6)
===============  ==============================  =====================================================

Both units read the fields of cfg_detect_t below from the bank that the beam-block carries.
mean_reset and variance_reset are the statistics an epoch start loads. Their register reset values
are the ones normalization implies: a normalized sample has a standard deviation of 16 codes, so a
valid channel adds a variance of (16 / 8)^2 = 4 to a fine sum, plus 1/384 for the rounding of the
coarse sum, and (4 + 1/384) * 256 rounds to 1025.

===================  ======  ==================================================================
Field                Width   Meaning
===================  ======  ==================================================================
candidate_threshold  16 s    event threshold, S/N with 7 fraction bits
trigger_threshold    16 s    trigger offer threshold, S/N with 7 fraction bits
min_valid_fraction   8       smallest valid fraction f of a box, in 1/256
baseline_shift       4       update rate k of baseline and variance
hold_limit           2       blocks in a row that a trial with an event keeps its statistics
cluster_trial_gap    16      trial gap G_T of the membership rule
cluster_time_gap     8       time gap G_S of the membership rule, in samples
mean_reset           16 s    baseline mu at an epoch start, 11 fraction bits, reset value 0
variance_reset       16      variance v at an epoch start, 8 fraction bits, reset value 1025
===================  ======  ==================================================================

3. Boxcars (pmt_box)
--------------------

3.1 Input samples
~~~~~~~~~~~~~~~~~

A fine sample holds a sum, a valid-channel count and an invalid bit. pmt_box first reduces it to a
triple (sum, count, bad). A sample whose invalid bit is set, or whose count exceeds NC, becomes
(0, 0, 1). Any other sample is kept as (sum, count, 0). Everything below uses these triples.

3.2 History and epochs
~~~~~~~~~~~~~~~~~~~~~~

Every (beam, trial) has a history of the 64 samples that precede the current beam-block. They are
the samples of that trial in the previous two beam-blocks of the beam that pmt_box received,
whatever their block numbers. Sample s of the current block is x(s) for s = 0 .. 31, the previous
beam-block supplies x(s) for s = -32 .. -1 (its sample s + 32), and the one before supplies
s = -64 .. -33 (its sample s + 64).

Each beam has an age a of 0, 1 or 2. A beam-block whose first sample has epoch_start set, and the
first beam-block of a beam after reset, use a = 0. Any other beam-block uses the age its beam has
kept, and after its last sample the beam keeps min(a + 1, 2). A history sample from the previous
beam-block is used only when a >= 1, and one from the beam-block before only when a = 2. Every
other history sample is flagged, that is (0, 0, 0). The history memory is therefore never read
before it was written.

3.3 Box sums and valid counts
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For box index i and current sample s, the box covers x(s - w(i) + 1) .. x(s). Its sum S, valid
count N and bad count I are the sums of the sums, counts and bad bits of those samples. S fits
21 bits signed and N fits 17 bits. The hardware forms them from running sums, which gives the same
values.

A box is valid when all three of these hold:

- I = 0, so no invalid sample lies in the box,
- N >= 1,
- 256 * N >= f * w(i) * NC, where f is min_valid_fraction.

The valid fraction of the box is F = min(255, N >>> (i + LC - 8)), which is floor(256 N / (w(i) NC))
limited to 8 bits. The third rule is the same as F >= f.

3.4 Baseline and variance
~~~~~~~~~~~~~~~~~~~~~~~~~

Every (beam, trial) has a baseline mu and a variance v per valid channel, in units of the fine sum.
mu is 16 bits signed with 11 fraction bits, and v is 16 bits unsigned with 8 fraction bits. A
beam-block uses the values left by the previous beam-block of its beam for every sample and every
box. When the beam-block has a = 0, or the read of the entry finds a double-bit error (section 5),
it uses mu = mean_reset and v = clamp(variance_reset, 16, 65535) instead.

After the last sample of the trial, the entry is updated from the 32 samples x(0) .. x(31) of the
current block, with mu and v as used above and k = baseline_shift:

::

  r(s)  = sum(s) * 2^11 - mu * count(s)                  Q.11, exact
  e(s)  = clamp(rnd(r(s), 11), -32767, 32767)
  A     = sum of r(s)          Q = sum of e(s)^2          C = sum of count(s)
  L     = 5 + LC + k
  mu'   = clamp(mu + rnd(A, L), -32768, 32767)
  v'    = clamp(v + rnd(Q * 2^8 - v * C, L), 16, 65535)

An invalid sample enters as (0, 0, 1) and therefore adds nothing to A, Q or C, so only valid data
moves the statistics. Because 2^(5 + LC) is the channel count of a whole block, the update is
mu' = mu + 2^-k (block mean - mu) times the valid fraction of the block, and no divide is needed.
mu' and v' are used by the next beam-block of the beam.

3.5 Statistics hold
~~~~~~~~~~~~~~~~~~~

A pulse that spans a block boundary would otherwise enter the baseline and variance that its own
later boxes use. Each entry therefore also keeps a hold count h (0 to 3). The trial has an event in
the block when the result of at least one of its samples 0 .. 31 is an event as defined in section
4.1 (snr_valid set and snr >= candidate_threshold of the block's bank). With L = hold_limit, the
entry written after the last sample of the trial is:

======================  =====================  =====================  ==========
Condition               mu written             v written              h written
======================  =====================  =====================  ==========
event and h < L         mu as used             v as used              h + 1
otherwise               mu'                    v'                     0
======================  =====================  =====================  ==========

h is read with mu and v, and it is 0 wherever the block uses the reset values of section 3.4
(a = 0 or a statistics entry with a double-bit error). "As used" means the values the block used,
so a held entry after an epoch start keeps the reset values. The limit bounds the hold: a trial
that has events in every block, for example after a rise in the noise level, still updates in one
block out of L + 1 and cannot lock. hold_limit = 0 turns the hold off.

3.6 Signal-to-noise ratio
~~~~~~~~~~~~~~~~~~~~~~~~~

The S/N of a valid box is computed as follows. (m, e) is the result of the inverse square root
defined in the section "Inverse square root", for which 1/sqrt(X) is about m * 2^-15 * 2^-e.

::

  D    = S * 2^11 - mu * N                 exact, 33 bits signed
  Dq   = rnd(D, 9)                         2 fraction bits
  X    = v * N                             32 bits unsigned, at least 16
  P    = Dq * m
  snr  = clamp(rnd(P, 6 + e), -32768, 32767)

snr is (S - mu N) / sqrt(v N) with 7 fraction bits (SNR_FRAC_BITS). An invalid box has no S/N.

3.7 Best width and box result
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Every fine sample gives exactly one box result, with the beam, block, bank, epoch_start, trial,
sample, first and last of the sample. The best box is the valid box with the greatest snr, and the
smaller width wins a tie. The remaining fields are given in the next table.

==============  =================================  ===================
Field           Some box valid                     No box valid
==============  =================================  ===================
snr_valid       1                                  0
width_index     index i of the best box            0
snr             snr of the best box                0
valid_fraction  F of the best box                  0
==============  =================================  ===================

3.8 S/N lanes and storage
~~~~~~~~~~~~~~~~~~~~~~~~~

Each box width has its own S/N lane, because a sample can need all seven results in one cycle.
The lanes share only the values fixed for the beam-block of a trial (mu, v and min_valid_fraction).
Lane i is sized to its own box, whose counts are bounded by the rules of section 3.3, as given
in the next table. The results are the same as with 17-bit N and 21-bit S everywhere, because no
value of the box exceeds these bounds.

=========  ==========================  ==================================================
Quantity   Bound                       Bits in lane i
=========  ==========================  ==================================================
N          w(i) * NC                   i + LC + 1, unsigned
S          w(i) * 2^14 in magnitude    15 + i, signed
X = v N    (2^16 - 1) * w(i) * NC      i + LC + 16, at most 32, unsigned
=========  ==========================  ==================================================

The inverse square root takes the square of its seed and the product of the seed square with the
table index from the seed table, so each lane multiplies only the low ten bits of the normalized
X. The steps and results are those of the section "Inverse square root".

Two small RAMs hold the rest of the working set. Both are SECDED-protected 1R1W register files
on the platform macros, and their words are listed in the next table at the full size.

==============  =====  ===================  ====================================================
RAM             Words  Word                 Use
==============  =====  ===================  ====================================================
trial copy      32     4 samples, 108 bits  every history word of the prefetch, in two halves of
                                            16 words, one for the trial in progress and one for
                                            the next trial
result queue    32     28 bits              width_index, snr, snr_valid and valid_fraction of
                                            up to 24 results waiting for the box port
==============  =====  ===================  ====================================================

Word p of a trial copy holds history samples 4p to 4p + 3 (x(4p - 64) to x(4p - 61)). The boxes of
64 and 32 samples drop x(s - 64) and x(s - 32) at sample s, which are history samples s and
32 + s, so each reads one copy word every four samples. The boxes of up to 16 samples drop samples
from a 16-sample register loaded at the trial start with the newest 16 history samples, which the
prefetch also keeps in flops. The sample fields of each queued result (sample, first, last) stay
in flops, and the fields that are fixed for a trial (beam, block, bank, epoch_start and trial) are
kept once per trial in a table of four entries. The sample fields of the oldest result and its trial
fields are copied into the output register as it reaches the head of the queue, so every field of the
box port is driven from a flop. The copy is made at least a cycle before the outcome of the result
reaches the output register, so it adds no latency. A port stage of two registers follows the
output register, so a result reaches the box port one cycle after it leaves the output register,
and the port keeps one transfer per cycle with ``ready`` reaching its flops through one gate.

The arrays of pmt_box that remain in flops are listed in the next table at the full size.

=====================  ==========  =====  ===============================================
Array                  Entries     Bits   Reason for flops
=====================  ==========  =====  ===============================================
prefetched tail        16 samples  432    filled four samples per cycle during the
                                          prefetch and copied whole at a trial start
newest samples         16 samples  432    loaded whole at a trial start and read at five
                                          taps in every cycle
copy words             4 words     432    the current and next word of each stream
sample fields          23 entries  230    written and read beside the result queue
trial contexts         4 entries   176    read by every queued result
box port fields        1 entry     54     sample and trial fields of the oldest result
=====================  ==========  =====  ===============================================

4. Clustering (pmt_cnd)
-----------------------

4.1 Events
~~~~~~~~~~

A box result is an event when snr_valid is set and snr >= candidate_threshold. An event has the
beam, trial t, width index i, snr, valid fraction F, peak time p = seq(block, sample) and start time
b = p - w(i) + 1. Every result, event or not, still marks the end of its beam-block when its last
bit is set.

4.2 Cluster table
~~~~~~~~~~~~~~~~~

Each beam owns a table of OPEN_CLUSTERS (16) slots, numbered 0 to 15. A slot is FREE, OPEN (a
cluster that still takes events) or CLOSED (a cluster already released, kept one more beam-block
only so that later events can be recognized as its continuation). A slot that is OPEN or CLOSED
holds the fields of the next table.

==================  ===========================================================================
Field               Value
==================  ===========================================================================
start, end          smallest start time b and greatest peak time p of the member events
trial_first/last    smallest and greatest trial of the member events
peak                peak time, trial, width index and snr of the peak event
member_count        number of member events, saturating at 65535
min_fraction        smallest valid fraction F of the member events
continuation        set when the cluster was opened as a continuation
chain               chain number, 16 bits (section 4.6)
==================  ===========================================================================

An event matches a slot when all four of these hold:

::

  d(c.end,   b - G_S) >= 0          event starts no later than G_S after the cluster ends
  d(p + G_S, c.start) >= 0          event ends no earlier than G_S before the cluster starts
  t - G_T <= c.trial_last           plain integers, t - G_T may be negative
  t + G_T >= c.trial_first

Events are taken one at a time in arrival order. An event that matches one or more OPEN slots
joins the lowest-numbered of them. Joining updates start, end, trial_first, trial_last,
member_count and min_fraction, and the peak moves to the event only if its snr is strictly
greater than the peak snr, so the earlier event keeps the peak on a tie. Clusters are never merged.

An event that matches no OPEN slot opens a new cluster with itself as the only member. The new
cluster takes the lowest-numbered FREE slot, or, when no slot is FREE, the lowest-numbered CLOSED
slot. Its continuation bit is set when the event matched at least one CLOSED slot, and it then
takes the chain number of its parent, the lowest-numbered CLOSED slot that the event matched. The
parent is read before the new cluster is written, so a continuation that takes the slot of its
own parent still gets the parent's chain number. When all 16
slots are OPEN the table is full: the event is dropped, it is counted, and the beam's table-full
mark is set (section 4.4). A dropped event still produces its event mark.

The slots of the loaded beam are held in flops, and the event is compared with every slot in the
same cycle, so one result is clustered per cycle. Each slot also compares the event's start and
peak time with its own start and end. The joined cluster is then formed once, from the slot that
the event joins, through the one read port of the table. While no event is being clustered, the
same port reads the slot being saved, the slot being ranked for the release order and the slot
being released.

4.3 Closing and release order
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

After the last result of beam-block B of a beam has been clustered, the end of the block is
processed in this order:

1. every CLOSED slot of the beam becomes FREE,
2. every OPEN slot whose peak time does not lie in block B (peak time >> 5 differs from B) closes,
   its record and, where due, its trigger offer are released, and it becomes CLOSED,
3. the end of the beam-block is signalled on the offer port (block_done, done_beam, done_block).

Because a cluster can only move its peak into the block being processed, the clusters that close
at the end of B have their peaks in block B - 1 in normal operation. This is the rule that a
cluster closes at the end of the block after its peak's block.

When the first result of a beam-block has epoch_start set, all OPEN slots of the beam are closed
and released before that result is clustered, as in step 2 but regardless of their peak block, and
every slot of the beam then becomes FREE. Releases of one step leave in increasing peak time,
and for equal peak times in increasing peak trial. Records of a beam are therefore in peak-time
order, and no cluster is released twice.

4.4 Records
~~~~~~~~~~~

Each released cluster gives one record_t. Its fields are defined in the next table. Trials and the
beam are zero-extended.

==================  ===========================================================================
Field               Value
==================  ===========================================================================
peak_seq            peak time
start_seq           start (smallest b of the members)
end_seq             end (greatest p of the members)
peak_trial          peak trial
trial_first         smallest member trial
trial_last          greatest member trial
snr                 peak snr
beam                beam
width_index         width index of the peak event
min_valid_fraction  smallest valid fraction of the members
flags               bits defined below, other bits 0
coincidence_count   0 (filled by pmt_coi)
drop_count          0 (filled by pmt_dma)
member_count        number of member events, saturating at 65535
record_sequence     per-beam count of records released before this one, modulo 2^16
==================  ===========================================================================

pmt_cnd sets the flag bits listed next. The vetoed and drops bits are left at 0 for pmt_coi and
pmt_dma.

=============  ===  ======================================================================
Flag           Bit  Set when
=============  ===  ======================================================================
CONTINUATION   0    the cluster was opened as a continuation
TRIGGERED      2    a trigger offer was released with the record
SATURATED      3    the peak snr is 32767
TABLE_FULL     4    an event of this beam was dropped since the beam's previous record
=============  ===  ======================================================================

4.5 Trigger offers, event marks and block end
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

A closing cluster whose peak snr is at least trigger_threshold gives one trigger offer, released
with its record and carrying the beam, peak time, peak trial, width index and peak snr. The
threshold is taken from the bank of the beam-block at whose end, or at whose epoch start, the
cluster closes. A cluster is offered only once, when it closes with its final peak.

Every event, including a dropped one, gives one event mark (beam, peak time, trial) on the offer
port in the cycle after it is clustered. Marks are never stalled. block_done pulses for one cycle
per beam-block, after all records and offers of its close have been queued.

Two block_done pulses are at least NUM_FINE_TRIALS x 32 + 23 cycles apart (4,119 at the reduced
size), and a checker asserts it. A beam-block has NUM_FINE_TRIALS x 32 results and one is clustered
per cycle, and the end of a block takes at least 23 further cycles in which no result is clustered
and so no mark is sent. A beam-block releases at most OPEN_CLUSTERS (16) records, because an epoch
start releases the open clusters before any result of its block is clustered, and the clusters
opened after it all have their peaks in that block.

5. Errors, counters and log
---------------------------

The history, the statistics, the trial copy, the result queue and the saved cluster tables are
kept in SECDED-protected RAM.
Single-bit errors are corrected and reported on the scrub port. A double-bit error is handled as
follows.

- History: a double-bit error in any history word read for (beam, trial) and beam-block B makes all
  64 history samples of that trial invalid, (0, 0, 1), for block B, and is counted and logged. The
  word is not repaired. A corrupted word holding samples of block B - 2 is overwritten by block B.
  A corrupted word holding samples of block B - 1 is read again for block B + 1, invalidates that
  history again, and is then overwritten by block B + 1. The invalid mark applies to the history as
  read for one beam-block and is never stored, so block B + 2 reads the samples that blocks B and
  B + 1 wrote and uses them as they are. Errors in words that section 3.2 flags are ignored,
  because such words are not read.
- Statistics: the entry is replaced by the reset values of section 3.4, with h = 0, for that
  block, counted and logged.
- Trial copy: a double-bit error in a copy word makes the box of 64 samples (for a word of
  history samples 0 to 31) or of 32 samples (history samples 32 to 63) invalid from the first
  sample that drops a sample of that word to the end of the trial. No other box and no later
  trial is affected.
- Result queue: a result whose word has a double-bit error leaves as if no box were valid
  (section 3.7), with its sample fields intact.
- Cluster table: a saved slot whose word has a double-bit error on restore becomes FREE and its
  cluster is lost without a record. Each lost slot is counted, and one log entry per restore names
  the lost slots.

Errors in the trial copy and the result queue are reported on the scrub port only, which the
register block counts and logs. They have no counter or log code of pmt_box.

pmt_box counts the events below, per beam.

==  =====================  ==============================================================
Id  Counter                Counts
==  =====================  ==============================================================
0   history_lost           trial histories made invalid by a double-bit error
1   statistics_reset       statistics entries reset after a double-bit error
2   invalid_trials         trials of a beam-block with at least one invalid input sample
3   epoch_starts           beam-blocks processed with age 0
==  =====================  ==============================================================

pmt_cnd counts the events below, per beam.

==  =====================  ==============================================================
Id  Counter                Counts
==  =====================  ==============================================================
0   clusters_opened        clusters opened, continuations included
1   events_dropped         events dropped because the table was full
2   records                records released
3   table_words_lost       saved slots lost to a double-bit error on restore
==  =====================  ==============================================================

The log codes of both units are listed next. Bits 15:0 of the info field hold bits 15:0 of the
block, bits 31:16 are given in the table, and the beam field holds the beam. A log entry waits in
a queue of four entries for the log port. pmt_cnd holds its input while that queue is full.
pmt_box does not take sample 0 of a trial while three or more entries are queued, and its input
is held meanwhile. The history and statistics read of a trial is issued when sample 0 of the trial
before it is taken (for the first trial of a beam-block, while its own sample 0 waits) and under
the same limit. Such a read can log two entries (history_ecc and statistics_ecc) and cannot be
held once issued, so the limit leaves room for both.

====  =======  =================  ==============================================================
Unit  Code     Name               Info bits 31:16
====  =======  =================  ==============================================================
box   0x01     history_ecc        trial whose history was made invalid
box   0x02     statistics_ecc     trial whose statistics were reset
cnd   0x01     table_full         events dropped in the beam-block, saturating at 65535
cnd   0x02     table_ecc          mask of the slots lost on restore, bit n for slot n
====  =======  =================  ==============================================================

The table_full entry is logged once per beam-block in which events were dropped, at its end. The
table_ecc entry carries the block of the beam-block whose first result caused the restore.

4.6 Chains
~~~~~~~~~~

A head is a cluster opened without a continuation. A head and every continuation that descends
from it through parents form one chain, which pmt_coi uses to judge the continuations of an event
together with its head. The chain number of a chain is the record_sequence of the head's record.

- When a head is released, its slot takes the record_sequence of its record as chain number, so
  that later continuations can copy it while the slot is CLOSED.
- A continuation keeps the chain number it copied from its parent when it opened.

Every record leaves on the record port with a 16-bit chain field beside it, which is not part of
record_t and does not reach the host ring. It holds the record's own record_sequence for a head
and the slot's chain number for a continuation. Because a chain number is a value and not a slot
index, a slot that is freed and taken by another cluster while its chain still has live
continuations changes nothing for that chain. Chain numbers repeat only after 65,536 records of one
beam. At an epoch start every slot becomes FREE, so no chain continues across it, and a lost slot
(section 5) ends its chain at that slot.

6. Throughput, concurrency and reset
------------------------------------

pmt_box takes one fine sample per cycle within a beam-block. The history of trial t + 1 is read
while trial t streams in, so only the first trial of a beam-block waits for its history, for about
20 cycles. pmt_cnd clusters one result per cycle. At a change of beam it saves one table and
restores the next in about 18 cycles, and the end of a beam-block takes about 20 cycles plus one
per record. Records and offers leave through queues of four entries each, and pmt_cnd holds its
input while either queue is full.

Requests that meet on one resource have the outcomes below.

- History and statistics RAM: the reads for trial t + 1 and the writes of trial t use different
  trials and never address one word in the same cycle. A trial's writes end long before the same
  trial of the next beam-block is read, because at least 127 other trials lie in between. The scrub
  step runs only in a cycle with neither read nor write, and a write to the scrubbed word wins
  over its write-back. The same scrub rule holds for the trial copy and the result queue.
- Trial copy: the prefetch writes the half that the trial in progress does not read. The first
  words of the next trial are read only after its prefetch has ended and the trial in progress has
  read its last word.
- Result queue: an entry is read at the earliest in the cycle after it was written, and the
  credits keep the write pointer from reaching an entry that has not been read.
- Cluster table RAM: the save of one beam and the restore of another use different words. A
  beam-block of the beam whose table is loaded needs no save or restore.
- An event that matches several OPEN slots joins the lowest-numbered one (section 4.2). Events of
  the next beam-block wait until the end of the previous one has been processed.

A reset empties every pipeline and queue, so results, records and offers in flight are lost.
pmt_box forgets the age of every beam, so the first beam-block of each beam after reset is
processed as an epoch start. pmt_cnd marks every beam's table empty, clears the table-full marks
and restarts every record_sequence at 0. Neither unit asserts ready from the second cycle of reset to the first cycle after it (Interface Specification, section 2).

After reset both units write every word of their RAMs with zeros, one word per cycle, so that the
scrubber never reads an unwritten word. pmt_box clears its history (beams x trials x 16 words) and,
in the same cycles, its statistics, its trial copy and its result queue, and pmt_cnd clears its
saved tables (beams x 16 words). Neither unit reads a RAM or takes a result from its input queue until its clear has ended, so its input
is held once the queue is full. The output ``cleared`` of each unit rises when its clear has ended.

pmt_cnd pulses ``block_retired`` for one cycle with ``retired_beam`` and ``retired_bank`` in the
cycle in which it pulses ``block_done`` (the end of a beam-block, after its records and offers are
queued). The register block takes the beam-block off the count of its bank in flight, which holds
the bank lock after a commit (Registers, section 4.2).
