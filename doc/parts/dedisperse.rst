Dedispersion (pmt_sb1, pmt_sb2)
===============================

1. Design
---------

Dedispersion runs in two stages on one beam-block (32 spectra of one beam) at
a time. pmt_sb1 reads the normalized spectra of the block from the input ring,
together with the history that its delays need, and runs a table-driven FDMT
inside each subband of 32 channels. It writes N(s) coarse series of 32 samples
per subband s into the subband ring, where the coarse trial k of a subband is
the k-th series of the top level of its plan. pmt_sb2 then reads, for each
group of eight fine trials and each subband, one window of a coarse series
from the subband ring and adds the 32 subbands at the offsets of the eight
trials. The fine samples go to pmt_box in a fixed order.

Both stages are driven by tables that software computes and loads: the FDMT
plan of pmt_sb1 and the delay table of pmt_sb2. Each table exists in two
banks, and the token of a beam-block names the bank it uses. The physics of
the band is only in the tables. The hardware adds what the tables say, so a
reference model follows sections 3 to 6 and needs no knowledge of the band.

Time is referenced so that every trial reads only the past. A coarse series
of stage 1 is referenced to its subband's lowest channel, and a fine series of
stage 2 to the band's low edge. Sample t of block B (t = 0 to 31) has the
spectrum sequence n = 32B + t. All sequence arithmetic is modulo 2^32.

The sizes used in this chapter are listed in the table below. S is the number
of subbands and G the number of trial groups.

=================  ==================================  ==========  =========
Name               Value                               Full size   Reduced
=================  ==================================  ==========  =========
S                  channels / 32 (NUM_SUBBANDS)        32          8
TILES              channels / 128                      8           2
G                  fine trials / 8 (NUM_GROUPS)        128         16
PLAN_DEPTH         12 x channels                       12,288      3,072
DELAY_DEPTH        2 x G x S                           8,192       256
BEAM_BLOCK_CYCLES  floor(256 x channels / 5)           52,428      13,107
PLAN_BUDGET        floor(9 x BEAM_BLOCK_CYCLES / 10)   47,185      11,796
MAX_TILE_HISTORY   160 samples                         160         160
LEVEL_ROWS         512 rows                            512         512
=================  ==================================  ==========  =========

BEAM_BLOCK_CYCLES is the core-clock time of one beam-block at full load
(0.625 channel-samples per cycle).

2. Sample formats and arithmetic
--------------------------------

A normalized sample is signed 8 bits, and the code -128 marks it flagged. A
flagged sample contributes nothing to any sum and is not counted.

A coarse sample is 16 bits: bits 15:6 hold the signed sum and bits 5:0 the
valid count. It is formed from the exact subband sum S (the sum of the valid
normalized samples that the plan adds, at most 32 of them) and their number c
as sum = sat10(floor((S + 4) / 8)) and count = c, where sat10 limits to the
range -512 to 511. Because the magnitude of S is at most 4,064, the limit is
never reached in a valid plan. A count of 63 marks the coarse sample invalid,
with sum 0, and every count above 32 read by stage 2 is treated as invalid.

A fine sample holds sum (15 bits signed), count (11 bits) and an invalid bit.
For a valid group, sum and count are the exact sums of the coarse sums and
counts that section 5.2 names, which always fit. For an invalid group every
fine sample of the group is sum 0, count 0, invalid 1.

3. Stage 1 (pmt_sb1)
--------------------

3.1 Tiles
~~~~~~~~~

pmt_sb1 processes a beam-block in TILES tiles of four subbands (128 channels)
in ascending order. Tile T covers channels 128T to 128T + 127 and subbands 4T
to 4T + 3. Its history H_T (0 to 160 samples) is word T of the plan. The tile
is read as H_T + 32 requests on the tile-read interface, one per spectrum, for
the sequences 32B - H_T to 32B + 31 in ascending order. Each request returns
four beats, and beat m holds channels 128T + 32m to 128T + 32m + 31, channel
128T + 32m + i in bits 8i+7:8i. Beat m therefore holds exactly subband 4T + m.

The tile buffer is double-buffered, so the reads of the next tile (of the same
or the next beam-block) are issued while the current tile computes. A tile is
invalid as a whole when any response beat of its reads has rsp_invalid set.

The tile buffer has 16 banks, one per adder lane, and each bank keeps two
copies of the tile, because every row reads its two sources at different times
in one cycle. A response beat is coded once, as eight granules of four channels
with their own check bits, and the code is written into both copies of its
bank. A lane decodes only the granule of the channel it reads, so a double-bit
error is found only by a read of a channel in its granule (Interface
Specification, section 11). One scrubber checks the same granule of every
copy in a step, in a cycle in which no copy is read or written. A corrected
granule is held in a register and written back into one copy at a time, in
the first cycle without a tile write. A tile write of that word wins over the
write-back. After each write-back, or a tile write that lands between the
read of the granule and its check, the granule is read again without a
report, and the step ends when no copy needs a correction.

Every copy of the tile buffer takes its addresses, enables and write code from
registers and returns its decoded granule and error flags from a register,
two cycles after the read. A response beat is written into the tile buffer
two cycles after it arrives. The work buffers are read one cycle after the
tile buffer, so the words of both sources meet in the same stage, and a row
reaches the series queue seven cycles after it is issued. These registers
allow the control, the lanes and the tile buffer copies to be laid out as
separate partitions.

The work buffers hold the rows of the levels below the top level, 512 rows
for each parity of the level. Every lane keeps two copies of its own values,
so that a row reads both sources in one cycle, and each value of 19 bits is
its own codeword. The first copies of the 16 lanes share their read address
and form one RAM word of 16 granules. The second copies are read at two row
addresses in one row, so each lane keeps them in a RAM of its own. A row of
sums is coded once per lane and written into both copies. One scrubber steps
both copies of every lane at one address in a cycle without a read or a write
of the work buffers, and writes a corrected value back in the next cycle. The
other granules of the wide word are rewritten with the codes just read, so a
double-bit error in one lane stays detectable. A row write in that cycle wins:
a write of the same word ends the step, and a write of another word makes the
step read again without a second report.

A double-bit error found in a read of the tile buffer, the work buffers, the
level directory or the plan while a tile computes makes invalid every series
of the tile that is written after the error is found, including the series
whose row read the word. Series written earlier keep their values. Because a
subband writes its series only in its top level, an error in a lower level of
a subband makes that subband and the later subbands of the tile invalid.

3.2 Plan semantics
~~~~~~~~~~~~~~~~~~

The plan of subband s has L_s levels (1 to 5). Level 0 is the 32 channels of
the subband. For channel c (0 to 31) of subband s in tile T,

  X_c[t] = (v, 1) if the normalized sample v of channel 32s + c at sequence
  32B + t is not flagged and t >= -H_T, and (0, 0) otherwise.

Every series value is a pair (sum, count) that is added component by
component. Level l (1 to L_s) is a list of entries, and the entry at position
p of level l defines series P_l,p. An entry holds two source indices a and b,
an offset d (0 to 127) and a row count r (2 to 15). Its series is defined for
t from 32 - 16r to 31:

  P_l,p[t] = R_l-1(a, t) + R_l-1(b, t - d)

where R_0(i, u) is X_i[u] for i < 32, and R_l-1(i, u) for l >= 2 is
P_l-1,i[u] if i is below the number of entries of level l-1 and u >= 32 - 16
r_i, with r_i the row count of that entry. Every other read is (0, 0). Sums and
counts are exact, because five levels add at most 32 samples.

The coarse series written for subband s are the entries of its top level L_s,
in position order: coarse trial k is P_L,k for t = 0 to 31, rounded as in
section 2. The number of top-level entries is N(s). Entries at positions 128
and above are computed but not written. When a tile is invalid, its four
subbands still write N(s) series each, with every sample (0, 63). When the
bank of the block holds no valid plan, no tile reads are issued and every
subband writes 128 series (k = 0 to 127) of invalid samples.

3.3 Series writes
~~~~~~~~~~~~~~~~~

Series are written in the order tile, subband, coarse trial, each ascending.
One series is two beats on the series-write interface with beam, block,
subband and trial set. Beat 0 holds samples 0 to 15 and beat 1 samples 16 to
31 (last set), sample i in bits 16i+15:16i of its beat. The done token of the
beam-block is sent once every series write of the block has been accepted.

Series beats wait for the series-write interface in a queue of 16 entries
(305 bits at the full size, 300 at the reduced size). The queue is a SECDED
RAM on register-file macros behind the queue wrapper (pmt_ecc_fifo), coded in
five granules after zeros pad the entry to a multiple of five bits. It takes
and gives entries in the cycles of a FIFO in flops. Its head is offered in the
cycle after it is written, and the lanes stop issuing rows while fewer entries
are free than rows are in flight. A corrected entry counts in ECC_CORRECTED.
An entry with a double-bit error in any granule is sent with every sample (0,
63), counts in ECC_UNCORRECTABLE and is logged with code 0x04, memory 3 and
the beam and block of the entry. The header fields are used as read, so a
double-bit error in the last granule, which holds them, can also send the beat
with a wrong beam, block, subband or trial, or lose the done token of its
beam-block.

3.4 Plan table
~~~~~~~~~~~~~~

The plan table is PLAN_DEPTH words of 32 bits per bank. The address map is
given in the following table.

=================  ===============================  =============================
Address            Word                             Layout
=================  ===============================  =============================
0 to TILES-1       tile header T                    bits 7:0 history H_T (0-160)
0x40 + s           subband header s                 bits 15:0 first entry address,
                                                    bits 18:16 level count L_s
0x80 and above     entry words                      see below
0xFFF0             load start (data ignored)        .
0xFFF1             load seal (data ignored)         .
=================  ===============================  =============================

The entries of a subband are stored level by level from its first entry
address, in position order. An entry word has the fields listed below. Other
bits are ignored and should be zero.

=========  ===========  ==========================================================
Bits       Field        Meaning
=========  ===========  ==========================================================
7:0        a            first source index
15:8       b            second source index
22:16      d            offset of the second source, samples
26:23      r            row count, 2 to 15 (history 16r - 32 samples)
27         level_end    last entry of its level
=========  ===========  ==========================================================

The plan is walked from the first entry address of the subband. A level ends at
a word with level_end set, and the subband ends with its L_s-th level.

3.5 Cost and loader checks
~~~~~~~~~~~~~~~~~~~~~~~~~~

The cost of a plan, in core cycles per beam-block, is

  cost = sum over entry words of r + 8 x (sum over subbands of L_s) + 8 x S

The loader adds r for every entry word and 8 x L_s + 8 for every subband
header word as they are written, so each word must be written once between
start and seal. The compute engine issues one row of 16 samples per cycle, so
an entry takes r cycles. A level waits 6 cycles for the results of the level
below, which the level and subband terms cover.
plan_cost shows the cost of the latest load. A load fails, and the bank stays
invalid, when any of the following holds:

* a tile header with H_T above 160,
* a subband header with L_s of 0 or above 5, or a first entry address below
  0x80 or at or above PLAN_DEPTH,
* an entry word with r below 2,
* more than 256 entries, or more than 512 rows in total (sum of r), in one
  level, counted in write order and restarted after each level_end,
* a word at an address outside the map,
* a tile or subband header not written since the start, or a cost above
  PLAN_BUDGET, at the seal.

3.6 Overrun
~~~~~~~~~~~

An overrun is counted and logged when the compute of a beam-block, from the
first row of its first tile to the release of its last tile, takes more than
BEAM_BLOCK_CYCLES cycles. The block is still completed. The compute time
equals the plan cost within a few percent when the tiles load in time.

4. Plan and delay table loading
-------------------------------

Both tables are loaded through their own pmt_table_if, one word per cycle with
write_valid. A load of bank k is a write to address 0xFFF0 (start), the table
words, and a write to address 0xFFF1 (seal). The start makes the bank invalid
and clears its error and cost. At the seal the bank becomes valid if no error
was found since the start, and otherwise stays invalid with load_error set.
load_error and plan_cost show the result of the latest start or seal. A table
word or seal that arrives while its bank is not loading (no start since the
last seal or reset) is not written and sets load_error, and the bank keeps its
state. After a reset both banks are invalid and not loading.

A bank is in use from the cycle its token is accepted to the end of the
beam-block in the unit (the done token accepted in pmt_sb1, the last fine
sample accepted in pmt_sb2). A write whose bank is the active bank or is in use
(including a token of that bank accepted in the same cycle) is rejected: it
changes nothing in the bank, sets load_error, and is counted and logged. A
token whose bank is invalid is processed without a table (sections 3.2 and
5.3). bank_busy is high while the bank other than active_bank is in use. It
comes from a flop in both units, so it shows the state of the cycle before.

Every table word that is held in RAM (the entry words of the plan and both
words of every delay-table entry) is stored in two copies, each with its own
SECDED check bits. The tile and subband headers of the plan are held in
flops. A load write and the sweep after reset write both copies. Every read by
the unit and every scrub step reads both copies of the word, and the outcome
is given in the table below.

=====================  =====================  =================================
First copy             Second copy            Outcome
=====================  =====================  =================================
no error               no error               first copy used
single-bit error       no or single-bit       first copy used, corrected
double-bit error       no or single-bit       second copy used, repair
no or single-bit       double-bit error       first copy used, repair
double-bit error       double-bit error       uncorrectable
=====================  =====================  =================================

A single-bit error in either copy counts as a correction (ECC_CORRECTED) and
is written back into both copies from the corrected value. A double-bit error
in exactly one copy is a repair: the value read from the other copy is used,
so the tile or trial group is computed normally and nothing is lost. The
value is written back into both copies in the second cycle after the read, or
later while load writes take the RAM write port. A read of the same word
before the write-back finds the error again and is served, counted and logged
again, but the units read a table word only once per tile or trial group, so
the write-back is always made before the next use. A repair counts TABLE_REPAIRS, logs code 0x07 with the bank and address of the
word, and a repair found by a scrub step is reported on the scrub port as a
correction, not as an uncorrectable error. A repair is also a correction, so
ECC_CORRECTED counts it as well. At most one write-back waits at a time. A
further error found by a read while one waits is still counted, logged and
served from the good copy, and its word is rewritten at its next read or
scrub step. The scrubber does not start a step while a write-back waits.

A double-bit error in both copies of a word read by the unit invalidates the
tile (stage 1) or the trial group (stage 2) of that block only, counts
ECC_UNCORRECTABLE and logs code 0x04 with memory 0. The word keeps its error
until it is rewritten by a new load, so later blocks that read it are invalid
as well. A scrub step that finds it reports an uncorrectable error on the
scrub port.

5. Stage 2 (pmt_sb2)
--------------------

5.1 Delay table
~~~~~~~~~~~~~~~

Group g (trials 8g to 8g + 7) reads, for every subband s, the coarse trial
k(g, s) and the offsets o(8g + i, s) = base(g, s) + delta(g, s, i) for i = 0
to 7. The eight trials of a group share the coarse trial of each subband. The
table is DELAY_DEPTH words per bank. The words of group g and subband s are
listed below. Other bits are ignored and should be zero. A word that is not
written by a load reads as zero, because of the sweep after reset.

==================  =========  =====================================================
Address             Bits       Field
==================  =========  =====================================================
2(gS + s)           6:0        k(g, s), coarse trial
2(gS + s)           26:16      base(g, s), samples (0 to 2,047)
2(gS + s) + 1       4i+3:4i    delta(g, s, i), samples (0 to 15), i = 0 to 7
0xFFF0, 0xFFF1      .          load start and seal as in section 4
==================  =========  =====================================================

A load fails when a first word has base + 15 > 32 x max_delay_blocks (the
configured maximum delay, read at the time of the write), or when a word lies
outside the map. plan_cost shows the largest
base + 15 of the latest load.

5.2 Windows and fine samples
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

For group g and subband s of block B, let X = 32B - base - 15 and a = X mod
16. One window request is issued with trial k(g, s), first sequence X - a, 3
beats if a <= 1 and 4 beats otherwise, and tag 32q + s, where q is the window
cache slot. Groups take the three slots in turn from reset, across beam-blocks,
so after n beam-blocks q = (n x NUM_GROUPS + g) mod 3. Beat m holds the coarse samples of sequences X - a + 16m
to X - a + 16m + 15. Requests are issued for g ascending and s ascending,
one at most every three cycles, as long as a cache slot is free, so up to two
groups are fetched ahead of the group being summed. A slot becomes free when
the last trial of its group has read the cache. The summation of group g
starts with subband s as soon as the window of (g, s) has arrived, one trial
per cycle.

With C_s,k[n] the coarse sample of sequence n of coarse series k of subband s,
fine trial j = 8g + i has, for t = 0 to 31,

  F_j[t] = sum over s of C_s,k(g,s)[32B + t - o(j, s)]

adding sums and counts separately. The group is invalid, and all its 256 fine
samples are (0, 0, invalid), when any of the following holds:

* a window response beat of the group has rsp_invalid set,
* a coarse sample used in the sum has a count above 32,
* a double-bit error is found in a window cache read, a window parameter read,
  a delay table read or an accumulator read of the group,
* the block's bank holds no valid delay table (then no requests are issued).

The window cache has 32 banks, one per lane, and bank b holds window
positions b and b + 32. Each position is one granule with its own check bits.
RAM 2h + u keeps half h of banks 16u to 16u + 15, so a response beat is coded
once and written as one word, and every operation reads the same word of the
four RAMs. Each lane decodes the granule of its bank from the half it needs.
A scrub step uses the same 32 decoders in a cycle without an operation or a
cache write, with every lane set to half h, and so checks the whole word of
RAMs 2h and 2h + 1. A word with a corrected granule and no double-bit error is
written back through the response beat encoders, one RAM per cycle. A step
writes each RAM back at most once and then moves on, so that a stuck bit does
not hold the scrubber on one word.

5.3 Output order
~~~~~~~~~~~~~~~~

Fine samples leave for g ascending, within a group for trial 8g to 8g + 7, and
within a trial for t = 0 to 31, one per cycle when accepted. beam, block, bank
and epoch_start repeat the token. first is set on trial 0 sample 0 and last on
trial NUM_FINE_TRIALS - 1 sample 31. The done token of the beam-block is sent
once every window response of the block has arrived.

5.4 Accumulators
~~~~~~~~~~~~~~~~

The fine sums of a group are formed in two buffers of eight trials by 32
samples. A sum has 10 + log2(NS) bits and a count log2(32 NS + 1) bits rounded
up, which is 15 and 11 bits at the full size and 13 and 9 bits at the reduced
size. Neither can overflow, and the fine sample widens them to its own 15 and
11 bits. Each buffer is a RAM of eight
words, one per trial, and a word holds the 32 samples as granules with their
own check bits. The operation of a trial reads its word one cycle before the
add, decodes all 32 granules, and writes the coded sums two cycles after the
read. The first subband of a group writes without reading. The next read of
the same word comes eight operations later, so no read meets a pending write.

The output side reads the other buffer, one word per fine sample, and decodes
only the granule of that sample. The RAM output is held while the sample
waits for the fine port. A buffer is released to the next group when its last
sample has moved to the fine port. A double-bit error found by an add makes
the trial group invalid. One found by an output read makes that fine sample
(0, 0, invalid) and is reported, and the other samples of the group keep their
values.

A buffer is scrubbed only while it neither sums nor drains, one word per step,
in a cycle in which no operation reads. The step passes through the add stage
with zero lane values, so a word whose granules are all correct or corrected
is written back recoded, and a word with a double-bit error is left as it
is.

6. Ports, counters and log
--------------------------

The ports of pmt_sb1 are listed in the table below. All are on clk.

==============  =========  ===================================================
Port            Direction  Meaning
==============  =========  ===================================================
clk, reset      in         core clock, synchronous reset (active high)
token           sink       pmt_token_if, beam-blocks readable in the input ring
tile_read       client     pmt_tile_read_if, spectra of a tile
series_write    client     pmt_series_write_if, coarse series blocks
done            source     pmt_token_if, beam-block written
plan_table      holder     pmt_table_if, FDMT plan
count           source     pmt_count_if, counter increments
log             source     pmt_log_if, error-log events
scrub           responder  pmt_scrub_if, scrub pacing and ECC reports
cleared         out        the RAM sweep after reset has finished
==============  =========  ===================================================

The tile_read requests and the series beats leave through a port register
with a spare entry (pmt_port_stage), so each reaches its port one cycle after
it is issued, at one per cycle. The window_read requests, which are issued at
least three cycles apart, leave through a port register without a spare, also
one cycle after they are issued. The done tokens of both units
leave through the same kind of stage in place of a two-entry queue, with the
same timing. A done token of pmt_sb1 reaches its port at the earliest two
cycles after pmt_mem has accepted the last series beat of its block, and its
BLOCKS increment is issued one cycle after the token is taken.

The ports of pmt_sb2 are listed in the table below. All are on clk.

==============  =========  ===================================================
Port            Direction  Meaning
==============  =========  ===================================================
clk, reset      in         core clock, synchronous reset (active high)
cfg_memory      in         max_delay_blocks for the load check
token           sink       pmt_token_if, beam-blocks readable in the subband ring
window_read     client     pmt_window_read_if, coarse series windows
fine            source     pmt_fine_if, fine samples to pmt_box
done            source     pmt_token_if, beam-block fully read
delay_table     holder     pmt_table_if, delay table
count           source     pmt_count_if, counter increments
log             source     pmt_log_if, error-log events
scrub           responder  pmt_scrub_if, scrub pacing and ECC reports
busy            out        high from a token's acceptance to its last fine sample
cleared         out        the RAM sweep after reset has finished
==============  =========  ===================================================

The counters of both units are listed below. Counters marked per beam count
for the beam of the token concerned, and the others count on beam 0.

==  ==========================  =========================================================  ========
Id  Name                        pmt_sb1 / pmt_sb2 counts                                   Per beam
==  ==========================  =========================================================  ========
0   BLOCKS                      beam-blocks completed                                      yes
1   INVALID_UNITS               invalid tiles / invalid trial groups                       yes
2   OVERRUNS                    overruns (pmt_sb1) / unused (pmt_sb2)                      yes
3   TABLE_REJECTS               rejected table writes                                      no
4   LOAD_ERRORS                 failed seals, and words or seals written outside a load    no
5   ECC_CORRECTED               cycles with a single-bit correction                        no
6   ECC_UNCORRECTABLE           cycles with a double-bit detection                         no
7   NO_TABLE                    beam-blocks processed without a valid table                yes
8   INVALID_READS               response beats with rsp_invalid                            yes
9   TABLE_REPAIRS               reads and scrub steps that repaired a table word           no
==  ==========================  =========================================================  ========

Increments wait in pending counts and leave on the count port one per cycle,
the counters taken in round-robin order. INVALID_READS keeps one count per
beam, and its lowest beam with increments waiting leaves first. The other
per-beam counters keep their waiting increments as up to two runs in arrival
order, each of one beam. A new run starts when the beam changes or the newest
run is full, and an increment that would need a third run is lost. A counter
without beams keeps one count. A count holds up to 65,535 increments and a run
up to 63, and an increment that finds its count or run full is lost. An
increment is never counted on another beam.

The sources bound what can wait. INVALID_READS counts at most one response
beat per cycle, for as long as the reads stream. The other per-beam counters
count at most once per tile, trial group or beam-block. A tile is read in at
least 128 beats and a trial group is summed in at least 256 cycles, while the
round robin serves every waiting counter within COUNTERS (10) cycles, so their
runs never fill and a third beam never meets two waiting runs. TABLE_REJECTS
and LOAD_ERRORS count at most one table write, which the register block passes
on at most once in three cycles, and the ECC counters count cycles with a
report. A count therefore fills only when the counters together count more
than once per cycle on average for a long stretch. With invalid beats in every
cycle beside a table write in every third cycle, that stretch is 196,605
cycles, the reads of 32 beam-blocks of pmt_sb1 at full size with the largest
tile history (6,144 beats each).

The log codes of both units are listed below. The info field is 32 bits.

=====  ==================  ============================================================
Code   Event               Info
=====  ==================  ============================================================
0x01   overrun             block number (pmt_sb1 only)
0x02   table write reject  bit 16 bank, bits 15:0 address
0x03   load error          bits 31:0 cost (pmt_sb1) or largest base + 15 (pmt_sb2)
0x04   double-bit error    bits 31:28 memory (0 table, 1 tile or window cache,
                           2 work buffer, 3 series queue), bits 26:0 block number
0x05   no valid table      block number
0x06   invalid unit        bits 31:24 tile (pmt_sb1) or group (pmt_sb2), bits 23:0
                           low bits of the block number
0x07   table repaired      bit 16 bank, bits 15:0 table address of the word
=====  ==================  ============================================================

The beam field holds the beam of the beam-block being processed for codes 0x04 and 0x05, and 0 for
codes 0x03 and 0x07, which concern a table rather than a beam. A corrupted tile-buffer or window-cache
word gives one 0x04 entry for every read of it.

A reset clears every control state: tokens in flight are lost and both banks
become invalid. No port accepts or offers a transfer from the second cycle of
the reset to the first cycle after it, in which the ready and valid outputs
are low (Interface Specification, section 2). After the reset the unit
writes zero to every word of its RAMs (both copies of the table), so that the
scrubber never reads a word that was not written. The sweep takes 2 x
PLAN_DEPTH cycles in pmt_sb1 and the larger of 2 x G x S and 8 x S cycles in
pmt_sb2, counted from the first cycle after the reset. During the sweep no
token is accepted and every table write that reaches the unit is rejected as
in section 4. The output ``cleared`` is low in reset and during the sweep and
high after it, and the register block shows it in STATUS.READY, refusing
table window writes until then. The scrubber steps every ECC RAM of the unit
on scrub.tick, in cycles in which that RAM is idle (every copy of the tile
buffer or of the work buffers). In every cycle the unit
sums the corrections and the double-bit detections that its scrub steps found
(one per word, or per granule in the tile buffer), and
the scrub port reports the two sums one cycle later. The reports of the tile
buffer and the work buffers are registered in the lanes first, so they reach
the port two cycles after the step.

7. Table generator
------------------

The tables are computed by ``dv/gen/pmt_tables.py`` from the band edges
f_low and f_high, the channel count and the trial count, with the cold-plasma
delay 4.148808 ms x DM x (f1^-2 - f2^-2) (f in GHz) and a sample time of
131.072 us. Channel c has its centre at f_low + (c + 0.5)(f_high - f_low) /
channels, and channel 0 is at the low edge. Fine trial j has a delay of 2j
samples across the band. With u(f) = (f_low^-2 - f^-2) / (f_low^-2 -
f_high^-2), the delay that trial j asks of channel c is L(j, c) = round(2j
u(f_c)), rounded half up. The realized delay of channel c of subband s in
trial j is o(j, s) plus the delay that coarse series k(g, s) gives the channel
in the plan, and the generator chooses both tables to bring the realized
delays as close to L(j, c) as the shared coarse series allows.

The tree is built bottom up. A node covers channels lo to hi and offers, for
every integer sweep D up to the largest that a trial needs across it, the
series whose delays come closest to D w(c), where w runs from 0 at lo to 1 at
hi in proportion to f^-2. Each such series adds one series of child lo to
mid-1 and, at an offset d, one of child mid to hi. The children and d are
chosen from the delays that the child series realize, so that the error over
the channels of the node is smallest. Series that give the same delays are
kept once.

The top level is chosen per trial group. For group g and subband s, the
generator tries every merge of a lower-half and an upper-half series at every
offset, and for each trial the offset o(j, s) that fits that trial best. It
keeps the choice with the smallest total misfit over the eight trials and 32
channels, where a channel e samples off costs e^2 + 1 and an exact one costs
nothing. Each distinct choice becomes one top-level entry, so N(s) is at most
the number of groups. Entries that no group reaches are dropped at every
level. Entries of a level are ordered by node, then by their delays. Row
counts are the smallest that cover what the level above reads. o(j, s) is
never negative, and base(g, s) is the smallest offset of the group.

The eight trials of a group share one coarse series, which can fit only the
middle of the group, so the outer trials are off by up to 7 (u(f_s,31) -
u(f_s,0)) samples at the top channel of the subband. The generator reads its
own table words back, forms the realized delay of every channel in every
trial, and fails when one is further than ceil(0.5 + 7 x the largest subband
span of u) from L(j, c). That limit is 1 sample for the full-size bands below
and 2 samples at the reduced size, where a subband spans an eighth of the
band. ``pmt_tables.py --self-test`` runs this check on all three bands.

The bands used by the tests are listed below. Both give the sweeps of section
1, 2,046 samples at full size and 254 at reduced size. Exact is the share of
(trial, channel) pairs whose realized delay equals L(j, c).

=======================  ========  ======  ======  ========  ======  ======  ======  ======
Band                     Channels  Trials  DM      sum N(s)  Cost    Lanes   Error   Exact
=======================  ========  ======  ======  ========  ======  ======  ======  ======
1,200-1,500 MHz          1,024     1,024   258.6   3,135     34,261  62.4 %  0.240   76.0 %
885-1,500 MHz (widest)   1,024     1,024   77.7    2,947     34,087  62.1 %  0.238   76.2 %
1,200-1,500 MHz          256       128     32.1    128       3,868   26.6 %  0.272   72.8 %
=======================  ========  ======  ======  ========  ======  ======  ======  ======

Error is the mean distance of the realized delay from L(j, c), in samples. A
band from 870 MHz needs more than 160 samples of tile history, so 885 MHz is
kept as the widest band. Lanes is the share of the 16 adder lanes that the
entries use, 16 x (sum of r) / (16 x BEAM_BLOCK_CYCLES). The generator prints
these figures and writes plan.txt and delay.txt, one "address data" pair in
hexadecimal per line, start word first and seal word last.
