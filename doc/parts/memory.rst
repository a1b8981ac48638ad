DRAM ring manager (pmt_mem)
===========================

1. Design
---------

pmt_mem keeps the two dedispersion rings in the LPDDR5 part and is the only
AXI4 manager on the DRAM port. It has four clients, each with its own AXI ID:
the input ring writer (normalized spectra from pmt_nrm), the stage-1 tile
reader and the subband ring writer (both used by pmt_sb1), and the stage-2
window reader (used by pmt_sb2). It also paces the two stages with beam-block
tokens, so that a block is handed to a stage only when every write response of
that block has returned, and a writer never enters a ring slot that a reader
may still need.

Ring slots advance with a counter per beam and ring. A slot index is never
computed from a sequence number. Every read is checked against the block its
reader is working on (the guard, section 6). A read that lies before the first
valid block of its epoch is answered with flagged data, and a read of a slot
that a failed write or an invalid spectrum has spoiled is answered invalid.
Neither touches DRAM, so power-up contents and data of an earlier epoch are
never used.

On an error response the beats concerned are answered invalid. A response
timeout quarantines the ID: every read or write in flight on it fails, and the
ID returns to service only after the late responses have been counted in. A
second timeout before that is fatal.

2. Ports
--------

The ports of pmt_mem are listed in the table below. All are on clk.

==================  =========  =====================================================
Port                Direction  Meaning
==================  =========  =====================================================
clk                 in         core clock
reset               in         synchronous reset, active high
cfg_memory          in         ring bases, K, maximum delay, response timeout
m_axi_dram_*        manager    AXI4, 2-bit ID, 40-bit address, 256-bit data
spectrum            sink       pmt_spectrum_if, normalized spectra from pmt_nrm
sb1_token           source     pmt_token_if, beam-blocks readable in the input ring
tile_read           manager    pmt_tile_read_if, stage-1 tile reads
series_write        manager    pmt_series_write_if, stage-1 series writes
sb1_done            sink       pmt_token_if, beam-blocks finished by pmt_sb1
sb2_token           source     pmt_token_if, beam-blocks readable in the subband ring
window_read         manager    pmt_window_read_if, stage-2 window reads
sb2_done            sink       pmt_token_if, beam-blocks finished by pmt_sb2
count               source     pmt_count_if, counter increments
log                 source     pmt_log_if, error-log events
fatal_error         out        high from a fatal timeout (section 7.3) until reset
==================  =========  =====================================================

The AXI signals are the m_axi_dram_* ports of pmt_top with the same names and
widths. Every burst is INCR (burst 1) of 32-byte beats (size 5) with full write
strobes. A write address is presented at the earliest in the cycle after the
last W beat of the burst before it. Its first W beat comes in the same cycle or
later. bready
and rready are high outside reset except for short waits, while a read beat
waits for its client to reach it in request order (section 5.5) or an internal
event queue is full.

3. Configuration
----------------

The fields of cfg_memory are listed below. They must not change while tokens
or requests are in flight. Software changes them only after reset and before
the first spectrum.

======================  ====  ==========================================================
Field                   Bits  Meaning
======================  ====  ==========================================================
input_ring_base         40    byte address of the input ring, bits 11:0 are ignored
subband_ring_base       40    byte address of the subband ring, bits 11:0 are ignored
subband_ring_blocks     8     K, block slots per series ring, 2 to SUBBAND_RING_BLOCKS
max_delay_blocks        8     D, the maximum delay of a stage-2 read, at most K - 2
response_timeout        16    cycles without a response before a timeout, 0 disables it
======================  ====  ==========================================================

When K is below 2 or above SUBBAND_RING_BLOCKS (16 at reduced size, 72 at
full size), or D is above K - 2, the configuration is in error. A
CONFIG_ERROR event is counted and logged whenever the condition begins, and
just after reset when it holds already. While K is out of range every series write
is rejected and every window read fails the guard. While D alone is too large,
the guard uses K - 2 instead of D. The stage-2 table loader rejects tables
beyond D, so a correct setup never reaches this case.

4. DRAM layout
--------------

Both rings are placed by software at 4 KB aligned bases. Because bits 11:0 of
the bases are ignored, a spectrum (NUM_CHANNELS bytes), a tile (128 bytes) and
a series slot (64 bytes) never straddle a 4 KB boundary, and only window reads
need to be split (section 5).

The input ring holds INPUT_RING_BLOCKS (8) block slots per beam of 32 spectra.
The byte address of channel c of the spectrum with sequence n written into
slot s of beam b is

  input_ring_base + ((b x 8 + s) x 32 + n[4:0]) x NUM_CHANNELS + c

The subband ring holds one ring of K slots for every (beam b, subband u,
coarse trial k), with k from 0 to 127 whether or not the plan uses it. A slot
is 64 bytes and holds the 32 coarse samples of one block, sample t in bytes
2t and 2t + 1 (little endian, coarse_sample_t). The byte address of slot s is

  subband_ring_base + ((((b x NUM_SUBBANDS + u) x 128 + k) x K + s) x 64)

The ring sizes are 8 x 32 x NUM_CHANNELS bytes per beam for the input ring
(256 KB at full size) and NUM_SUBBANDS x 128 x K x 64 bytes per beam for the
subband ring (18 MB at full size with K = 72).

5. Client requests and bursts
-----------------------------

5.1 Input ring writes
~~~~~~~~~~~~~~~~~~~~~

A spectrum arrives as SPECTRUM_BEATS beats on the spectrum port with ``last``
on the final beat. beam, seq, epoch_start and bank are taken from the first
beat and ``invalid`` from the last. The spectrum is written as one burst of
SPECTRUM_BEATS beats (32 at full size) with ID 0 into the slot of the beam's
current block. Section 6.1 gives the slot and when a spectrum waits.
The spectrum port is registered on entry. A two-entry input stage drives
``spectrum.ready`` from a flop and places every other input of the port one
gate before a flop, and it accepts up to two beats while the writer decides
where the spectrum goes, with one transfer per cycle at full rate. The beats of
a granted burst then pass a second two-entry register stage on their way to W,
so that ``m_axi_dram_wready`` does not reach ``spectrum.ready`` and the
spectrum data does not reach ``m_axi_dram_wdata`` in the same cycle. A beat
therefore leaves on W at the earliest two cycles after it was accepted.

5.2 Subband ring writes
~~~~~~~~~~~~~~~~~~~~~~~

A series block arrives as two beats on the series-write port with ``last`` on
the second. beam, block, subband and trial are taken from the first beat. It
is written as one 2-beat burst with ID 1 into the slot of the beam's granted
block (section 6.2). A write whose beam holds no granted block, or whose block
differs from it, is rejected: its beats are accepted and dropped, nothing is
written, and SERIES_REJECTED is counted and logged.

The port takes one beat per cycle. A write is checked against the grant of its
beam as it held in the cycle the first beat was accepted. The address is then
computed in three pipeline stages, and accepted writes wait in order in a queue
of four writes, with their beats in a buffer of eight, until the write channel
takes them. The block end from sb1_done passes through the same pipeline and
queue, so it stays behind every write accepted before it.

5.3 Tile reads
~~~~~~~~~~~~~~

A tile request (beam b, sequence n, tile T) reads channels 128T to 128T + 127
of spectrum n of beam b as one 4-beat burst with ID 2. Beat m holds channels
128T + 32m to 128T + 32m + 31. The request is answered with four beats and
``rsp_last`` on the fourth.

5.4 Window reads
~~~~~~~~~~~~~~~~

A window request (beam b, subband u, trial k, first sequence n, beats m from 1
to 4, tag) reads the coarse samples of sequences n' to n' + 16m - 1 of series
(b, u, k), where n' is n with bits 3:0 cleared. Beat i holds sequences
n' + 16i to n' + 16i + 15, sample j of the beat in bits 16j + 15:16j. The
request is answered with m beats, ``rsp_last`` on the final one and
``rsp_tag`` equal to the request's tag on every beat. A beats value of 0 or
above 4 is illegal.

The beats of one request span one to three blocks. The part in one block is a
segment of one or two beats. Each segment is classified on its own (section
6.3). Segments that go to DRAM are issued with ID 3, and two neighbouring DRAM
segments share one burst unless the second slot wraps to slot 0 or starts a new
4 KB page. A request therefore becomes one to three bursts, and no burst ever
crosses the ring wrap or a 4 KB boundary.

5.5 Response order and capacity
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Responses return to each client in its request order, whether they come from
DRAM or are substituted. Beats are sent as soon as they are available, and the
client must accept them in the cycle they are valid. A client treats a
request as invalid when any of its beats has ``rsp_invalid`` set.

Each read ID holds at most 16 bursts outstanding on the AXI port, so up to 32
reads are outstanding, 16 of them for stage 2. A request passes a classifying
pipeline (four stages for tiles, five for windows) into its client's response
queue of 32 bursts or substituted segments. The pipeline takes one request per
cycle and holds while the queue is full, and req_ready is low while it holds.
Responses leave at one beat per cycle. Each write ID holds at most 16 bursts
whose response is outstanding.

The read queues and the series write data sit in SECDED RAMs on register-file
macros (pmt_ecc_fifo, MACRO_MIN_BITS of 0). A three-entry output stage in
flops is filled from the RAM ahead of the head, and a push into an empty path
goes straight to the stage, so each queue takes, holds and gives its entries in
exactly the cycles of a FIFO in flops. The RAMs are not scrubbed, because every
entry is checked when it leaves the RAM a few cycles after its write. The
fields that keep a queue in step with the AXI channels stay in flops beside
it. The next table gives the queues at the full size.

=========================  =======  ======  ===========================================
Queue                      Entries  Store   Entry
=========================  =======  ======  ===========================================
read response, per ID      32       flops   kind, beats, last, tag
read location, per ID      32       RAM     beam and block of the response entry
read address, per ID       32       RAM     address and burst length
series write data          8        RAM     one beat, coded as four 64-bit granules
series write last          8        flops   last flag of the beat
series write tracking      48       flops   burst or block marker and its block
=========================  =======  ======  ===========================================

The tracking queue stays in flops. Its entries release blocks to stage 2, and a
double-bit error in a marker would release a wrong block, which no check
downstream could catch. A double-bit error in the other queues has the effect
below. Each one is counted and logged as QUEUE_ECC_ERROR, and each corrected
single-bit error is counted as QUEUE_ECC_CORRECTED (section 9).

====================  =================================================================
Queue                 Effect of a double-bit error in an entry
====================  =================================================================
read location         the beam and block logged for that burst, if it fails, are those
                      read from the damaged word; its data are not affected
read address          the burst is never issued. Once every earlier burst of the ID has
                      completed, its response entry is answered invalid without R beats
                      and counted and logged as a read error of the client
series write data     the beat is still written, so the burst stays whole, and the slot
                      of the burst is marked bad as for a failed write
====================  =================================================================

Two FIFOs have no full check at their input, because their producer keeps them
from filling. The input writer issues a burst only while fewer than 16 entries
wait in its tracking queue. An ID in quarantine takes a late response only
while two of the four places of its timer's event queue are free, which keeps
room for its one timeout and one fatal event. A bound checker asserts for both
FIFOs that no entry is pushed while the FIFO is full.

6. Rings, guards and pacing
---------------------------

Every beam has, for each ring, a writer position and at most one block
granted to its reader. Block numbers are seq[31:5] and are compared in serial
arithmetic modulo 2^27.

6.1 Input ring writer
~~~~~~~~~~~~~~~~~~~~~

The writer of a beam keeps its current block, that block's slot and whether
the block is full (its spectrum with seq[4:0] = 31 has been taken). A spectrum
of beam b is classified as below, in this order.

=========================================  ==============================================
Case                                       Action
=========================================  ==============================================
first spectrum of the beam after reset     new epoch at this spectrum, slot 0
epoch_start set                            new epoch at this spectrum
seq is not the previous seq + 1            SEQUENCE_ERROR counted and logged, then new
                                           epoch at this spectrum
seq[4:0] = 0                               new block in the next slot
otherwise                                  same block and slot
=========================================  ==============================================

A new epoch starts a new block. If the current block is full, the new block
takes the next slot (modulo 8). If it is not full, the partial block is
abandoned and the new block reuses its slot. An abandoned block never gets a
token. A new block clears the bad mark of its slot, and an invalid spectrum
sets it.

The block that starts an epoch carries epoch_start in its token, and its first
valid sequence is the sequence of the spectrum that started it. The token
carries the bank of the first spectrum of its block. A block
becomes readable when its spectrum with seq[4:0] = 31 and every earlier
ID-0 burst have their responses. It is then queued for stage 1.

A spectrum that needs the next slot waits in the input stage while
three or more blocks of its beam have been started by the writer and not yet
finished by stage 1 (sb1_done). Stage 1 reads at most INPUT_HISTORY_BLOCKS (5)
blocks behind its token, so the writer can never enter a slot that stage 1
still needs. The 8 slots hold the block of stage 1, its 5 blocks of history and
2 blocks ahead of it.

6.2 Stage-1 tokens and the subband ring writer
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Readable input blocks are queued in the order they became readable, and
sb1_token offers the head of the queue when all of the following hold for its
beam:

* no block of the beam is granted to stage 1 (one token per beam at a time),
* at most min(K - D - 1, 2) blocks of the beam have been granted to stage 1
  and not yet finished by stage 2 (sb2_done).

When sb1_token offers a block, it becomes the beam's stage-1 block for
reading (its slot and, with epoch_start, its first valid sequence are latched)
and the beam's granted block for writing. Its subband slot is the next slot
modulo K (slot 0 for the first grant after reset), and the bad mark of that
slot is cleared. Stage 2 reads at most D blocks behind its token, so with at
most K - D - 1 blocks ahead of it the writer can never enter a slot that stage
2 still needs.

sb1_done must name the granted block of its beam. It ends the grant. The block
becomes readable in the subband ring once every ID-1 burst accepted before
sb1_done has its response, and it is then queued for stage 2. sb2_token offers
the head of that queue when no block of its beam is granted to stage 2, and
sb2_done ends that grant. When sb2_token offers a block, its slot and, with
epoch_start, the block itself as the first valid block of the epoch are
latched for the window reads of the beam. A done token that names no granted
block of its beam is ignored and counted and logged as TOKEN_ERROR.

The reads of a block are classified against its grant, so the clients must
close a block only after its traffic. pmt_sb1 sends sb1_done after every
series write of the block has been accepted and every tile response has
arrived, and pmt_sb2 sends sb2_done after every window response of the block
has arrived. A read that arrives after its block was closed is classified
against the next grant of the beam.

Both queues are first-in first-out across beams, so a head that must wait
holds back the beams behind it. It waits only for progress of the other stage,
so the pacing cannot deadlock.

6.3 Read classification
~~~~~~~~~~~~~~~~~~~~~~~

A tile read of block B' = n[31:5] and each segment of a window read (block B')
is classified against the reader's granted block B of its beam, in the order
below. The first matching row applies. H is INPUT_HISTORY_BLOCKS (5) for tile
reads and D (section 3) for window reads.

=================================================================  =======  ===============
Condition                                                          Result   Counter
=================================================================  =======  ===============
no block of the beam is granted                                    invalid  TILE_GUARD,
                                                                            WINDOW_GUARD
B' after B (the read passes its writer)                            invalid  as above
B - B' above H                                                     invalid  as above
before the epoch's first valid sequence (tile) or block (window)   flagged  TILE_FLAGGED,
                                                                            WINDOW_FLAGGED
slot of B' marked bad                                              invalid  TILE_BAD_SLOT,
                                                                            WINDOW_BAD_SLOT
otherwise                                                          DRAM     none
=================================================================  =======  ===============

The slot of B' is the slot of B less B - B', modulo 8 or K. The guard follows
from the pacing of section 6: the reader's block is readable, so a read never
passes its writer, and a read at most H blocks behind it never meets a slot
that is being written, because H plus the writer's lead stays below the ring
depth. Guard results are counted once per request and logged (section 9).

6.4 Substituted data
~~~~~~~~~~~~~~~~~~~~

Flagged and invalid answers do not touch DRAM and return the beats below.

==============  ======================================  ===================
Client          Flagged beat                            Invalid beat
==============  ======================================  ===================
tile read       every byte 0x80, rsp_invalid 0          every byte 0x80,
                                                        rsp_invalid 1
window read     every sample 0x0000 (sum 0, count 0),   every sample 0x003F
                rsp_invalid 0                           (sum 0, count 63),
                                                        rsp_invalid 1
==============  ======================================  ===================

A DRAM beat with RRESP SLVERR or DECERR, and a beat cut by a timeout or the
fatal state, is returned as the invalid beat of its client.

7. Errors
---------

7.1 Error responses
~~~~~~~~~~~~~~~~~~~

A read beat with RRESP SLVERR (2) or DECERR (3) is answered invalid. The other
beats of the burst are unchanged. TILE_READ_ERROR or WINDOW_READ_ERROR is
counted and logged once per burst. EXOKAY is treated as OKAY.

The log entry names the block B' that the burst read (section 6.3), not the
block B of the token being processed, so for a history read B' lies up to H
blocks before B. The segments of a window request that are read from DRAM
share one burst unless the ring wrap or a 4 KB boundary lies between them, and
such a burst names the block of its first segment.

A write with BRESP SLVERR or DECERR marks the slot of its block bad, and
INPUT_WRITE_ERROR or SERIES_WRITE_ERROR is counted and logged. The block still
becomes readable and its token is still sent. Every later read of the slot is
answered invalid until a new block is started in it.

7.2 Timeouts and quarantine
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A burst is outstanding from the cycle its address is presented on AW or AR to
its B response or last R beat, so an address channel that never accepts also
times out. The timer of an ID counts the cycles in which it has an outstanding
burst and no response beat of that ID is presented (RVALID or BVALID with that
ID), and it restarts from zero in every other cycle. A write ID's timer also
restarts on each of its W handshakes. When the timer reaches response_timeout
the ID times out. TIMEOUT_ID0 to TIMEOUT_ID3 is counted and logged. Then:

* every burst outstanding on the ID fails. Read beats not yet returned are
  answered invalid in request order, including the rest of a burst cut midway,
  and counted as read errors. Failed writes mark their slots bad and are counted
  as write errors, and their blocks still become readable.
* the ID is quarantined. Nothing new is issued on it. A request granted in the
  cycle in which the timeout is reached is still presented in the next cycle.
  It is not one of the failed bursts and completes as usual. Read requests keep being
  accepted and classified while the client's queue has room, and substituted
  answers still flow in order behind the failed bursts. A writer holds its next
  burst (the input stage fills and spectrum.ready goes low, or series_write.ready
  stays low for a first beat).
  Series writes accepted before the timeout wait in the writer's queue, and a
  spectrum whose burst was decided before the timeout but not yet granted the
  write channel waits as well.
* every response that arrives for the failed bursts (a late response) is
  counted in and dropped, and LATE_ID0 to LATE_ID3 is counted per burst. When
  all of them have arrived the ID returns to service, a RECOVERED event is
  logged, and its queued requests are issued as normal.

7.3 Fatal state
~~~~~~~~~~~~~~~

If the timer of a quarantined ID reaches response_timeout again, the second
timeout is fatal: FATAL is counted and logged (TIMEOUT is not counted again),
and fatal_error is set and stays set until reset. pmt_mem then issues no new AXI
request on any ID and answers every request without DRAM. A request granted in
the cycle of the fatal timeout is still presented, and it is answered and
counted like every other request of the fatal state. Reads not answered yet
become invalid and are counted as read errors. A request classified for DRAM is
answered invalid and counts and logs as a read error with response code 0. The
other classes of section 6.3 are answered as there. Spectra and series writes
are accepted and dropped, their slots are marked bad and each burst is counted
as a write error. Every write burst still waiting for its B response fails. Its
slot is marked bad, and it counts and logs as a write error. B responses that
arrive later are dropped. Late responses of a quarantined ID are still counted
in, and the last one logs RECOVERED, although nothing is issued again until
reset. Quarantine no longer holds any client, and tokens keep
flowing. An address already presented stays valid until it is accepted, and a
burst whose W beats had begun is completed first. If the subordinate never
takes the rest of that burst, its writer stays stalled, because AXI gives no
way to abandon a burst. Otherwise the pipeline keeps running on invalid data,
and no candidate comes from it.

7.4 Unexpected responses
~~~~~~~~~~~~~~~~~~~~~~~~

A response beat whose ID has no outstanding burst is accepted and dropped, and
UNEXPECTED_RESPONSE is counted and logged.

8. Outcomes where requests meet
-------------------------------

The cases in which two requests meet on one slot or resource are listed below.

.. list-table:: Outcomes where requests meet
   :header-rows: 1

   * - Case
     - Outcome
   * - read of a slot whose block is being written
     - cannot happen, because the pacing of section 6 keeps the writer out of every slot within the reader's guard
   * - read of a block not yet readable
     - the reader holds no token for it, so the read passes its writer and is invalid
   * - read and write of one address in flight together
     - cannot happen, as above. AXI does not order the two, and pmt_mem never relies on it
   * - spectrum and series bursts
     - the write channel is granted round robin per burst, and W beats are never interleaved
   * - tile and window reads
     - AR is granted round robin between the two IDs, and R beats of the two may interleave
   * - late response after a timeout
     - counted in and dropped, never delivered
   * - timeout while the ID has requests queued
     - queued requests wait and are issued after the ID returns to service. Only bursts already presented fail
   * - timeout in the middle of a burst
     - beats already delivered stand, and the rest are invalid
   * - sb1_done and sb2_done of one beam in one cycle
     - both are taken, and the counts of section 6.2 see both
   * - done token and the next token of the beam in one cycle
     - the done token is taken first, and the next token is offered from the next cycle
   * - error response on one beat
     - only that beat is invalid
   * - second timeout while quarantined, with writes of the ID still to be accepted
     - fatal state (section 7.3). The writes are accepted and dropped

9. Counters and error log
-------------------------

pmt_mem increments the counters below on its pmt_count_if. Counters marked per
beam carry the beam concerned, and the others carry beam 0. Guard, flagged and
bad-slot counters count once per request that has at least one such segment.

====  ===================  ========  ====================================================
Id    Name                 Per beam  Increment
====  ===================  ========  ====================================================
0     SPECTRA              yes       spectrum accepted
1     INVALID_SPECTRA      yes       spectrum with invalid set on its last beat
2     SEQUENCE_ERROR       yes       spectrum out of sequence (section 6.1)
3     INPUT_WRITE_ERROR    yes       input-ring burst failed (error response, timeout)
4     SERIES_WRITE_ERROR   yes       subband-ring burst failed (error response, timeout)
5     SERIES_REJECTED      yes       series write outside the granted block
6     TILE_READ_ERROR      yes       tile burst with an error beat or cut by a timeout
7     WINDOW_READ_ERROR    yes       window burst with an error beat or cut by a timeout
8     TILE_FLAGGED         yes       tile request answered flagged
9     WINDOW_FLAGGED       yes       window request with a flagged segment
10    TILE_BAD_SLOT        yes       tile request answered invalid from a bad slot
11    WINDOW_BAD_SLOT      yes       window request with a segment in a bad slot
12    TILE_GUARD           yes       tile request outside the guard
13    WINDOW_GUARD         yes       window request with a segment outside the guard
14    TIMEOUT_ID0          no        timeout on ID 0 (input ring writes)
15    TIMEOUT_ID1          no        timeout on ID 1 (subband ring writes)
16    TIMEOUT_ID2          no        timeout on ID 2 (tile reads)
17    TIMEOUT_ID3          no        timeout on ID 3 (window reads)
18    LATE_ID0             no        late burst counted in on ID 0
19    LATE_ID1             no        late burst counted in on ID 1
20    LATE_ID2             no        late burst counted in on ID 2
21    LATE_ID3             no        late burst counted in on ID 3
22    UNEXPECTED_RESPONSE  no        response beat for an ID with nothing outstanding
23    TOKEN_ERROR          yes       done token naming no granted block
24    FATAL                no        second timeout of a quarantined ID
25    CONFIG_ERROR         no        configuration error began (section 3)
26    LOG_LOST             no        error-log event lost because the log FIFO was full
27    QUEUE_ECC_CORRECTED  no        single-bit error corrected in a queue entry
28    QUEUE_ECC_ERROR      no        double-bit error in a queue entry (section 5.5)
====  ===================  ========  ====================================================

Events go through a four-entry FIFO to pmt_log_if. When the FIFO is full the
event is lost and LOG_LOST is counted. The unit field is UNIT_MEM and the log
codes equal the counter ids. The codes and their info fields are listed in the
next table. A response code of 0 in bits 31:30 means the burst was cut by a
timeout or the fatal state.

====  ===================  =====  ===========================================================
Code  Event                Beam   Info
====  ===================  =====  ===========================================================
2     SEQUENCE_ERROR       beam   sequence of the spectrum
3     INPUT_WRITE_ERROR    beam   bits 31:30 BRESP, bits 26:0 block
4     SERIES_WRITE_ERROR   beam   bits 31:30 BRESP, bits 26:0 block
5     SERIES_REJECTED      beam   bits 26:0 block of the write
6     TILE_READ_ERROR      beam   bits 31:30 RRESP of the first error beat, bits 26:0 block B'
                                  read by the burst (section 7.1)
7     WINDOW_READ_ERROR    beam   as code 6
12    TILE_GUARD           beam   bits 26:0 block read
13    WINDOW_GUARD         beam   bits 26:0 block of the first segment outside the guard
14    TIMEOUT_ID0          0      bits 15:0 bursts outstanding at the timeout
15    TIMEOUT_ID1          0      as code 14
16    TIMEOUT_ID2          0      as code 14
17    TIMEOUT_ID3          0      as code 14
18    RECOVERED_ID0        0      bits 15:0 late bursts counted in; the ID is in service
19    RECOVERED_ID1        0      as code 18
20    RECOVERED_ID2        0      as code 18
21    RECOVERED_ID3        0      as code 18
22    UNEXPECTED_RESPONSE  0      bit 2 set for a B beat, clear for an R beat, bits 1:0 ID
23    TOKEN_ERROR          beam   bit 31 set for sb2_done, clear for sb1_done, bits 26:0
                                  block of the token
24    FATAL                0      bits 1:0 ID
25    CONFIG_ERROR         0      bits 15:8 K, bits 7:0 D
28    QUEUE_ECC_ERROR      0      bits 2:0 queue: 0 tile location, 1 tile address, 2 window
                                  location, 3 window address, 4 series write data
====  ===================  =====  ===========================================================

10. Reset
---------

A reset clears every control state of pmt_mem: ring positions, grants, queues,
bad marks, timers, quarantine and fatal_error. Outstanding AXI transactions
are dropped together with the subordinate, which shares the reset. The DRAM
port accepts no transfer during reset, and the ports towards other units
accept none from the second cycle of reset to the first cycle after it
(Interface Specification, section 2). After reset the first spectrum of every beam starts a new epoch, so no
DRAM content written before the reset is ever read as valid data. A transfer
in the first cycle after reset is accepted normally on the DRAM port and one
cycle later on the other ports.
