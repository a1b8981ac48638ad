Every working memory of the block is a SECDED RAM behind the ECC wrapper
(pmt_ecc_ram), behind the mirrored wrapper (pmt_ecc_ram_mirror) for the two
search tables, behind the queue wrapper (pmt_ecc_fifo) for the queues of
pmt_mem and pmt_nrm, or coded by granule for the stage-1 tile buffer and the
stage-2 accumulators. This section gives the word layout of each memory, when its
words are read, and what a double-bit error in one word damages, so that an
error placed in one word of one beam has a known effect.

Every RAM sits behind a wrapper (pmt_ram_1r1w with one read and one write
port, pmt_ram_sp with one port). Read data appears in the cycle after the read
and holds until the next read, which stage 2 relies on while pmt_box stalls it.
A macro that holds an array must therefore keep its output while its read
enable is low (Synthesis and Layout Flow, section 3). A read of the word being written in the same
cycle returns the old word. An array over 4,096 bits is tiled onto the
platform macros in the layout, and so is a smaller 1R1W array whose instance
sets MACRO_MIN_BITS below its size. The queue wrapper and the queue and queue
copy of pmt_rob set it to 0.

The queue wrapper keeps a three-entry output stage in flops in front of its
RAM, so that it takes, holds and gives entries in exactly the cycles of a
FIFO in flops. A push into an empty path goes straight to the stage, and the
others are read from the RAM into the stage ahead of the head. Its RAM is not
scrubbed, because every entry is checked as it leaves the RAM, a few cycles
after its write. A wide entry can be coded in granules, and a double-bit error
in any granule marks the entry.

1. Protection
-------------

A word of DATA_W bits is stored as an extended Hamming codeword of DATA_W + c
+ 1 bits, with c the smallest number of check bits for which 2^c >= DATA_W +
c + 1. Codeword bit p - 1 holds Hamming position p for p = 1 to DATA_W + c.
The check bits sit at the positions that are powers of two, the data bits at
the other positions in ascending order, and the top codeword bit is the parity
of all the others. One inverted codeword bit is corrected, and any two
inverted bits are detected as a double-bit error.

The tile buffer, the window cache and the accumulators are coded by granule.
Each granule of a word (32 data bits in the tile buffer, one sample in the
window cache and the accumulators) is its own codeword as above, so a word of n
granules holds n independent codewords. A read decodes only the granules it
uses, and an error is found only by a read or a scrub step that decodes its
granule. In the tile buffer every granule is a separate RAM
(pmt_ecc_ram_granule), a scrub step checks one granule, and a corrected granule
is written back alone. The window cache is scrubbed through the 32 decoders of the
summation lanes. A scrub step reads one address of all four RAMs and checks
half h of every bank, which is the whole word of RAMs 2h and 2h + 1, and
reports at most one correction and one double-bit error per RAM word. A word
with a corrected granule and no double-bit error is written back through the
encoders of the response beat, one RAM per cycle, and the word is read again
before the second write-back. In
the accumulators a scrub step checks every granule of a word and writes the
word back when each granule is correct or corrected.

A double-bit error is handled by the unit that reads the word, as given in
section 3. The word keeps its error until it is written again. A scrub step
that finds the error reports it on the scrub port of the unit (ECC_UNCORRECTABLE
of the register block, IRQ_STATUS.ECC and a log entry) and leaves the word
unchanged, so it adds a report but does not change the effect.

2. Word layouts
---------------

The memories are listed in the next table with their depth at the full and
reduced sizes and their data width without check bits. NB, NC and NT are
NUM_BEAMS, NUM_CHANNELS and NUM_FINE_TRIALS, S is NUM_SUBBANDS and P is
POOL_BUFFERS (NB x 17).

====================  ========  =========================  =========  ========  ========
Memory                Unit      Address                    Full       Reduced   Data
====================  ========  =========================  =========  ========  ========
statistics            pmt_nrm   NC/2 x beam + pair         16,384     512       114
spectrum buffer       pmt_nrm   NC/32 x half + beat        64         16        256
pool                  pmt_rob   reorder section 10         69,632     2,176     64
queue                 pmt_rob   FIFO position              544        68        51, 42
queue copy            pmt_rob   FIFO position              544        68        15, 9
tile buffer           pmt_sb1   64 x slot + 4 x row + m    128        128       8 x 32
work buffer           pmt_sb1   512 x parity + row         1,024      1,024     16 x 19,
                                                                                19
series queue          pmt_sb1   FIFO position              16         16        5 x 61,
                                                                                5 x 60
window cache          pmt_sb2   S x q + s                  128        32        16 x 16
window parameters     pmt_sb2   S x q + s                  128        32        36
accumulators          pmt_sb2   trial                      8          8         32 x 26, 32 x 22
history               pmt_box   16 x (NT x beam + trial)   524,288    8,192     108
                                + 8 x half + word
box statistics        pmt_box   NT x beam + trial          32,768     512       32
trial copy            pmt_box   16 x half + word           32         32        108
box result queue      pmt_box   queue position             32         32        28
cluster table         pmt_cnd   16 x beam + slot           512        64        172, 163
read location         pmt_mem   FIFO position              32         32        32, 29
read address          pmt_mem   FIFO position              32         32        48
series write data     pmt_mem   FIFO position              8          8         4 x 64
pool responses        pmt_nrm   FIFO position              8          8         65
counters              pmt_csr   NB x id + beam             1,024      128       32
error log             pmt_csr   FIFO position              32         32        52
====================  ========  =========================  =========  ========  ========

Where two data widths are given, the first is for the full size and the
second for the reduced size, and n x w is n granules of w bits. The work
buffer is the exception: its first copies of the 16 lanes are one RAM of 16
granules, and its second copies one RAM of 19 bits per lane. Parity is that of
the level whose rows the word holds, and row is the base of the entry plus its
row. The tile buffer
has 16 banks of two copies each, the window cache four RAMs and the
accumulators one RAM per buffer, and their depths are per bank or RAM. The counters have one RAM per unit, and the read
location and read address queues one RAM per read ID. The
coincidence map, record queue and beam-block queue are described in sections 2, 3.1 and 7 of
the coincidence part. The plan table
and the delay table keep every word in two copies (section 4 of the
dedispersion part), at RAM address PLAN_DEPTH x bank + address for the plan,
and with the even and the odd word of delay entry e in two RAMs at address
bank x 2^k + e, where 2^k is the entries of one bank.

The fields of each word are given below, from bit 0 upwards. Unsigned fields
are integers, and signed ones two's complement.

==================  ===========================================================
Memory              Fields
==================  ===========================================================
statistics          channel 2 x pair in bits 56:0 and channel 2 x pair + 1 in
                    bits 113:57, each as variance (32 bits, U16.16), mean (24
                    bits, U8.16) and seeded (1 bit) from the low end
spectrum buffer     normalized channel 32 x beat + i in bits 8i+7:8i
pool                channel 256k + 8w + i of word w of channel block k in bits
                    8i+7:8i
queue               channel blocks present (CHANNEL_BLOCKS bits), buffer
                    number, sequence (32 bits), beam, from the low end
queue copy          buffer number and beam, from the low end, of the queue
                    entry at the same FIFO position
tile buffer         channel 128T + 32m + 4g + i of the tile in bits 8i+7:8i of
                    granule g
work buffer         value of lane l as total (13 bits) and count (6 bits) from
                    the low end, in granule l of the first copies and in the
                    RAM of bank l of the second copies
series queue        one beat entry: data (256 bits, sample i in bits
                    16i+15:16i), last, trial, subband, token (epoch start,
                    bank, block, beam), block end and beat, from the low end,
                    with bits wg+w-1:wg in granule g for w bits per granule
window cache        coarse sample of bank 16u + i in granule i of RAM 2h + u:
                    count in bits 5:0, sum in bits 15:6
window parameters   eight 4-bit offsets, trial 8g + i of the group in bits
                    4i+3:4i, and the window phase a in bits 35:32
accumulators        sample i of the trial in granule i, as sum and count from
                    the low end (15 and 11 bits at the full size, 13 and 9 bits
                    at the reduced size)
history             sample 4 x word + i of one beam-block in bits 27i+26:27i,
                    as sum (15 bits), count (11 bits) and invalid (1 bit) from
                    the low end
box statistics      variance v in bits 15:0, baseline mu in bits 31:16
cluster table       min_fraction (8), member_count (16), snr (16),
                    width_index (3), peak_trial, trial_last, trial_first (one
                    trial each), peak_seq, end_seq, start_seq (32 each),
                    continuation (1), state (2: 0 FREE, 1 OPEN, 2 CLOSED)
counters            count (32 bits)
error log           beam (8), code (8), unit (4), info (32)
read location       block (27 bits) and beam, from the low end
read address        burst length less one (8 bits) and address (40 bits), from
                    the low end
series write data   bits 64g+63:64g of the beat in granule g
pool responses      pool word in bits 63:0, read_error in bit 64
==================  ===========================================================

The indices that place a beam or a block in a word are defined as follows.

- Spectrum buffer: half is the half that the first pass of the spectrum
  wrote.
- Tile buffer: tile T of a beam-block takes slot T mod 2, because every
  beam-block loads an even number of tiles. The spectrum of sequence 32B + t,
  for t = -H_T to 31, lies in bank t mod 16 at row 1 - floor(t / 16) (0 to
  11), and beat m (subband 4T + m) of its read at m. Copies a and b hold the
  same data for the two read ports.
- Window cache: q is the cache slot of the group (dedispersion section 5.2),
  s the subband and h = p div 32 for window position p. Position p of the
  window lies in bank p mod 32 and holds the coarse sample of sequence X - a +
  p. Bank 16u + i keeps half h in granule i of RAM 2h + u.
- History: half is the half that the beam-block wrote. The n-th beam-block of
  a beam after reset (n = 0, 1, ...) writes half (n + 1) mod 2, and it reads
  the other half for the beam-block before it and its own half for the one
  before that.
- Trial copy: word p of a half holds history samples 4p to 4p + 3 of one
  trial. The prefetch writes the half that the trial in progress does not read.
- Box result queue: width index, snr, snr_valid and valid fraction of one
  result, written in the order of the results.
- Cluster table: the 16 words of a beam hold its slots 0 to 15 as they were at
  the last save of the beam.
- Counters: id and beam of the counter, in the RAM of its unit.

3. Effect of a double-bit error
-------------------------------

The next table gives when each word is read and what a double-bit error found
there damages. A word is harmed only if the error is present when it is read.
Every damage stays inside the beam and block named.

==================  =============================  ==========================================
Memory              Word read                      Damage and report
==================  =============================  ==========================================
statistics          by every spectrum with a       both channels of the word seeded again
                    buffer of the beam             (normalization section 6), STATISTICS_ECC
spectrum buffer     by the second pass, after the  the spectrum is invalid, BUFFER_ECC
                    first pass wrote it
pool                by pmt_nrm, after the packet   the spectrum is invalid, READ_ERROR, and
                    that wrote it                  its input ring block is marked bad, so
                                                   every tile that reads it is invalid
queue               when the entry reaches the     the slot leaves flagged and its buffer is
                    head of the queue              released (reorder section 10.4)
queue copy          when the entry reaches the     none unless the queue word is also in
                    head of the queue              error, then the buffer is released at
                                                   the repair (reorder section 10.4)
tile buffer         by the FDMT of the tile,       series of the tile written from then on
                    after the tile is loaded,      are invalid (dedispersion section 3.1)
                    granule g by reads of
                    channels 4g to 4g + 3
work buffer         by the rows of the next level  series of the tile written from then on
                    of the subband, after the row  are invalid (dedispersion section 3.1)
                    that wrote it
series queue        as the entry moves to the      the beat is sent with every sample
                    output stage                   invalid, ECC_UNCORRECTABLE (dedispersion
                                                   section 3.3)
window cache,       by the summation of the        the trial group of that beam-block is
window parameters   group, after the window has    invalid (dedispersion section 5.2)
                    arrived
accumulators        by the add of every subband    in an add, the trial group is invalid,
                    after the first, and by the    and in the output read, that fine
                    output read of the sample      sample is invalid (section 5.4)
history             at the start of each trial of  the trial history is invalid for that
                    a beam-block of age 1 or 2     beam-block (detection section 5)
box statistics      at the start of each trial of  reset values for that trial and
                    a beam-block of age 1 or 2     beam-block (detection section 5)
trial copy          once by its trial, four        the box of 64 or 32 samples is invalid to
                    samples before it is needed    the end of the trial (detection section 5)
box result queue    once, before the result        the result leaves with no valid box
                    leaves                         (detection section 5)
cluster table       at the restore of the beam,    the slot becomes FREE and its cluster is
                    when a beam-block of it        lost (detection section 5)
                    follows one of another beam
counters            by an increment or a read      the counter restarts (registers section
                                                   6.4)
error log           when the entry moves up to     the entry is delivered as read, and the
                    the two oldest, which are      error counts as a double-bit report of
                    held in flops                  the register block (registers section 7.1)
read location       as the entry moves to the      the beam and block logged for that burst
                    output stage                   if it fails (memory section 5.5),
                                                   QUEUE_ECC_ERROR
read address        as the entry moves to the      the burst is answered invalid without
                    output stage                   DRAM access, read error of the client,
                                                   QUEUE_ECC_ERROR
series write data   as the entry moves to the      the slot of the burst is marked bad,
                    output stage                   QUEUE_ECC_ERROR
pool responses      as the entry moves to the      taken as a pool read error: the spectrum
                    output stage                   is invalid, READ_ERROR, and the scrub
                                                   port of pmt_nrm reports it
==================  =============================  ==========================================

The timing below decides whether an error that is placed while the block runs
is read at all.

- The spectrum buffer, pool, tile buffer and window cache are written before
  every read of the same word, so an error placed while the pipeline is idle
  is overwritten unread. A test places it after the write and before the read:
  a pool word between the packet and the token's pool read (for example
  while the spectrum port is stalled and the token waits in the queue), a
  tile word in the cycle in which slot_loaded of its slot is first seen high,
  and a window cache word in the cycle in which slot_arrived of its slot and
  subband is first seen high. The FDMT reads a slot only after it is loaded,
  and summation reads a window only after it has arrived.
- Every level-1 entry of subband 4T + m reads rows 0 and 1 of beat m in copy
  a at its channel a, and subband 4T computes before any series of the tile is
  written. An error in granule g of one of those words of beat 0 therefore
  makes every series of the tile invalid when a level-1 entry of subband 4T has
  a in 4g to 4g + 3 (every plan from the table generator has one for each g). Window position 31 is read by every trial of the group, so an
  error there always makes the group invalid.
- An accumulator word is written by the first subband of its group before any
  read, so an error placed while the group sums is read by the next subband.
  Once the group has been summed, every sample is read once for output.
- A statistics word is read by the next spectrum of its beam that has a
  buffer. A channel of the word that is valid in that spectrum (present and
  not masked) is seeded by it, so its normalized sample there is 0, and a
  flagged one is left not seeded.
- A history word of a beam with age 2 is read by the next two beam-blocks of
  the beam: the word of the older half by the next one only, before that
  beam-block overwrites it, and the word of the newer half by both. An error
  in the newer half therefore invalidates the trial for two beam-blocks, and
  one in the older half for one. Box statistics words are read by the next
  beam-block of the beam and then rewritten.
- A cluster table word of the beam whose table is loaded (the beam of the
  latest beam-block) is rewritten by the next save before it is read again,
  so an error there has no effect. Every other beam restores its 16 words at
  its next beam-block. Each word found in error counts in table_words_lost,
  whatever the state of its slot, and the restore logs one table_ecc entry
  with their mask.
- Queue words of pmt_rob are read only between the read and write pointers
  of the queue. The entry at the head sits in a register and cannot be hit.
- A queue of pmt_mem or pmt_nrm reads a RAM word in the cycle after its write
  at the earliest, and an entry pushed while nothing older is in the RAM never
  passes through it. An error is therefore placed while the queue holds more
  entries than its output stage, in a word between the read and the write
  pointer of the wrapper (read_pointer, write_pointer).

4. Verification notes
---------------------

In simulation the codewords lie in the behavioural array of the RAM wrapper
(pmt_ram_1r1w, array ``storage``, one codeword per address, or one word of
granule codewords for the accumulators). The paths inside
pmt_top are listed in the next table. A path with [b] names one of the banks,
and the two copies of a mirrored RAM are g_copy[0] and g_copy[1].

==================  ==============================================================
Memory              Path of the codeword array
==================  ==============================================================
statistics          u_nrm.u_stats.u_ram.u_ram.storage
spectrum buffer     u_nrm.u_buffer.u_ram.storage
pool                u_rob.u_pool.u_ram.u_ram.storage
queue               u_rob.u_queue.u_ram.u_ram.storage
queue copy          u_rob.u_queue_tag.u_ram.u_ram.storage
tile buffer         u_sb1.u_lanes.g_bank[b].u_tile_a.g_granule[g].u_ram.storage and
                    u_tile_b
work buffer         u_sb1.u_lanes.u_work.u_ram_a.storage, codeword of lane l in
                    bits 25l+24:25l, and
                    u_sb1.u_lanes.u_work.g_copy_b[l].u_ram_b.storage
series queue        u_sb1.u_writer.u_beats.g_granule[g].u_ram.u_ram.storage
accumulators        u_sb2.u_sum.u_accumulators.g_buffer[b].u_ram.storage, codeword
                    of granule i in bits 32i+31:32i (28i+27:28i at the reduced
                    size)
plan table          u_sb1.u_table.u_entries.g_copy[c].u_copy.u_ram.storage
window cache        u_sb2.u_sum.g_cache[r].u_ram.storage, codeword of
                    granule i in bits 22i+21:22i
window parameters   u_sb2.u_sum.u_params.u_ram.storage
delay table         u_sb2.u_table.u_first.g_copy[c].u_copy.u_ram.storage and u_second
history             u_box.u_history.u_history_ram.u_ram.storage
box statistics      u_box.u_history.u_statistics_ram.u_ram.storage
trial copy          u_box.u_history.u_copy_ram.u_ram.storage
box result queue    u_box.u_output.u_outcome_ram.u_ram.storage
cluster table       u_cnd.u_save.u_table_ram.u_ram.storage
coincidence map     g_coincidence.u_coi.u_map.u_ram.u_ram.storage
record queue        g_coincidence.u_coi.u_decide.u_hold_ram.u_ram.storage
beam-block queue    g_coincidence.u_coi.u_decide.u_group_queue.u_ram.u_ram.storage
counters            u_csr.u_counters.g_bank[u - 1].u_bank.u_ram.u_ram.storage for
                    unit u
error log           u_csr.u_log.u_fifo.u_ram.u_ram.storage
read location       u_mem.u_tile_port.u_locations.g_granule[0].u_ram.u_ram.storage
                    and u_mem.u_window_port.u_locations
read address        u_mem.u_tile_port.u_addresses.g_granule[0].u_ram.u_ram.storage
                    and u_mem.u_window_port.u_addresses
series write data   u_mem.u_series_writer.u_data.g_granule[g].u_ram.u_ram.storage
pool responses      u_nrm.u_fetch.u_response_fifo.g_granule[0].u_ram.u_ram.storage
==================  ==============================================================

The signals below, in the instances named, show a test when to place an
error.

==================  ==============================================================
Instance            Signals and meaning
==================  ==============================================================
u_rob.u_queue       read_pointer and write_pointer: words from read_pointer up to
u_rob.u_queue_tag   write_pointer (exclusive, modulo P) hold entries behind the
                    head. A push advances write_pointer when ram_write is high
                    and is written into the RAM at the next rising edge, while
                    staged is high and staged_address names the word, so an
                    error placed in the cycle of ram_write is overwritten
u_csr.u_log.u_fifo  read_pointer and stored: the stored words from read_pointer on
                    (modulo 32) hold the entries behind the two oldest
u_sb1.u_fetch       slot_token[s] and slot_tile[s]: the tile in slot s, and
                    slot_loaded[s]: its reads have all been written
u_sb2.u_issue       slot_started[q], slot_token[q] and slot_group[q]: cache slot q
                    holds that group of that beam-block, and slot_arrived[q][s]:
                    the window of subband s has arrived
g_coincidence.      ram_read_address and ram_write_address: words from the first up
u_coi.u_decide.     to the second (exclusive, modulo 2 x NB - 2) hold the descriptors
u_group_queue       behind the two held in registers, and ram_count counts them
==================  ==============================================================

A test that compares the ECC counters exactly writes SCRUB_INTERVAL to 0
while its errors are in place, so that no scrub step reaches them first.
