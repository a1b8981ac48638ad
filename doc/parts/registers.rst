.. =============================================================================
.. registers.rst : register map of pmt_csr
.. =============================================================================

Registers (pmt_csr)
===================

pmt_csr is the register block of Piemontite-FRB. It is a 32-bit AXI4-Lite subordinate with a 16-bit
byte address, and it holds the configuration of every unit, the table-loading windows, the event
counters, the error log, the interrupt logic and the scrub pacing of the SECDED RAMs. The C header
``include/pmt_regs.h`` defines every offset, mask and shift named in this part, and a unit test
fails when the header and the RTL register map differ.

1. AXI4-Lite access
-------------------

Addresses are byte addresses and bits 1:0 are ignored, so every access is one aligned 32-bit word.
The block accepts one write and one read at a time. AW and W are accepted independently and in
either order, and the write is performed once both are held. A read is performed once AR is held.
When a write and a read could both be performed in the same cycle, the write is performed first, so
the read returns the value after the write. Responses are given in the table below.

========== ======== =======================================================================
Response   Code     Given for
========== ======== =======================================================================
OKAY       0        every accepted access, including writes to read-only registers (ignored)
SLVERR     2        a rejected write (section 4.3 and 5), a counter read with an
                    uncorrectable word or an index outside the map (section 6)
DECERR     3        an address that is not in the map (the write is ignored, a read returns 0)
========== ======== =======================================================================

Byte strobes apply to every read-write field: a byte lane whose ``wstrb`` bit is 0 keeps its old
value. For write-1-to-clear, write-only and command bits, a lane with a zero strobe is treated as
all zeros. A write into a table window needs all four strobes, otherwise it is rejected. Reads of
write-only registers return 0.

While the core reset is asserted, ``awready``, ``wready`` and ``arready`` are low in every cycle of
reset, and ``bvalid`` and ``rvalid`` are low from its second cycle. Reset ends any access in progress without a response. An access presented in
the first cycle after reset is accepted normally.

2. Register map
---------------

Every register of the block is listed below. Access types: RO read only, RW read-write, W1C write 1
to clear, WO write only, WC any write clears, WO/RO a command register whose reads show state. Reset values marked "size" depend on the build size
and are given in section 2.1. A register whose content gives no bit range (SCRUB_INTERVAL,
RING_ENTRIES, OUT_DECIDE_DEADLINE, RING_COALESCE_CYCLES) holds 32 bits. Bits outside the fields listed read 0 and ignore writes.

====== ========================== ====== ============ ==================================================
Offset Name                       Access Reset        Content
====== ========================== ====== ============ ==================================================
0x0000 ID                         RO     0x504D5446   chip identifier, "PMTF"
0x0004 VERSION                    RO     0x00010000   major version in bits 31:16, minor in 15:0
0x0008 BUILD                      RO     size         build sizes and options (table 2.2)
0x000C SCRATCH                    RW     0x00000000   free for software
0x0010 STATUS                     RO     note         live status bits (table 2.3)
0x0014 SCRUB_INTERVAL             RW     0x00000400   cycles between scrub ticks, 0 = scrubbing off
0x0020 IRQ_STATUS                 W1C    0x00000000   interrupt status (section 3)
0x0024 IRQ_ENABLE                 RW     0x00000000   interrupt enable, same bits
0x0028 IRQ_PENDING                RO     0x00000000   IRQ_STATUS and IRQ_ENABLE
0x002C IRQ_FORCE                  WO     --           a 1 sets the IRQ_STATUS bit
0x0030 COMMIT_CONTROL             WO/RO  0x00000000   commit command and state (table 2.4)
0x0034 COMMIT_BLOCK               RW     0x00000000   bits 26:0: block number at which a commit applies
0x0040 MEASURE_CONTROL            RW     0x00000001   bit 0 RUN, bit 1 CLEAR (WO, reads 0)
0x0044 MEASURE_CYCLES             RO     0x00000000   core cycles counted while RUN is 1
0x0048 MEASURE_BUSY               RO     0x00000000   of those, cycles in which stage 2 was busy
0x0080 NET_MAC_LOW                RW     0x00000000   station MAC bits 31:0
0x0084 NET_MAC_HIGH               RW     0x00000000   bits 15:0: station MAC bits 47:32
0x0088 NET_IP                     RW     0x00000000   station IPv4 address
0x008C NET_UDP_PORT               RW     0x00000000   bits 15:0: UDP destination port
0x0090 NET_PORT_VID               RW     0x00000000   bits 11:0: port VLAN ID for untagged frames
0x00A0 ROB_MAX_JUMP               RW     0x00000080   bits 15:0: maximum jump in spectra
0x00A4 ROB_BEAM_TIMEOUT           RW     size         lost-beam timeout in core cycles
0x00A8 ROB_RESYNC_BEAMS           RW     0x00000002   bits 3:0: beams needed for the time base quorum
0x00C0 MEM_INPUT_BASE_LOW         RW     0x00000000   input ring base bits 31:0
0x00C4 MEM_INPUT_BASE_HIGH        RW     0x00000000   bits 7:0: input ring base bits 39:32
0x00C8 MEM_SUBBAND_BASE_LOW       RW     size         subband ring base bits 31:0
0x00CC MEM_SUBBAND_BASE_HIGH      RW     0x00000000   bits 7:0: subband ring base bits 39:32
0x00D0 MEM_RING_BLOCKS            RW     size         bits 7:0 subband ring slots K, bits 15:8 maximum delay in blocks
0x00D4 MEM_RESPONSE_TIMEOUT       RW     0x00004000   bits 15:0: DRAM response timeout in core cycles
0x0100 OUT_VETO_BEAMS             RW     size         bits 7:0: veto when more beams than this see an event
0x0104 OUT_DECIDE_DEADLINE        RW     size         coincidence decision deadline in core cycles
0x0108 OUT_TRIGGER_HOLDOFF        RW     0x00000010   bits 15:0: trigger holdoff per beam, in spectra
0x010C OUT_COINCIDENCE_BINS       RW     0x00000400   bits 1:0 time_shift, bits 11:8 trial_shift (cell size)
0x0120 RING_BASE_LOW              RW     0x00000000   host ring base bits 31:5, bits 4:0 read 0
0x0124 RING_BASE_HIGH             RW     0x00000000   host ring base bits 63:32
0x0128 RING_ENTRIES               RW     0x00000000   ring size in records, 0 = ring off
0x012C RING_PRODUCER              RO     0x00000000   producer index from pmt_dma
0x0130 RING_CONSUMER              RW     0x00000000   consumer index written by software
0x0134 RING_COALESCE_COUNT        RW     0x00000008   bits 15:0: records per interrupt
0x0138 RING_COALESCE_CYCLES       RW     0x00001000   longest wait for an interrupt in core cycles, 0 = none
0x0140 COUNTER_INDEX              RW     0x00000000   counter index (table 6.1)
0x0144 COUNTER_DATA               RO     --           value of the indexed counter
0x0148 COUNTER_LOST               RO     0x00000000   increments lost during the clear after reset
0x0160 LOG_STATUS                 RO     0x00000000   bits 15:0: entries in the error log
0x0164 LOG_HEAD                   RO     0x00000000   oldest entry, first word (table 7.1)
0x0168 LOG_INFO                   RO     0x00000000   oldest entry, info word
0x016C LOG_POP                    WO     --           any write removes the oldest entry
0x0170 LOG_OVERFLOW               WC     0x00000000   entries dropped because the log was full
0x0180 PLAN_PAGE                  RW     0x00000000   bits 3:0: page of the FDMT plan window
0x0184 DELAY_PAGE                 RW     0x00000000   bits 3:0: page of the stage-2 delay window
0x0188 PLAN_COST                  RO     --           plan cost reported by pmt_sb1
0x018C DELAY_COST                 RO     --           cost word reported by pmt_sb2
0x0200 SEARCH_BANK0 (6 registers) RW     note         search settings, bank 0 (table 2.5)
0x0220 SEARCH_BANK1 (6 registers) RW     note         search settings, bank 1 (table 2.5)
0x0400 BINDING0..15 (4 each)      RW     0x00000000   binding table, 16 bytes per entry (table 2.6)
0x0600 CHANNEL_MASK0              RW     0x00000000   channel mask of bank 0, channels / 32 words
0x0680 CHANNEL_MASK1              RW     0x00000000   channel mask of bank 1, channels / 32 words
0x8000 PLAN_WINDOW                WO     --           16 KB window into the FDMT plan table
0xC000 DELAY_WINDOW               WO     --           16 KB window into the stage-2 delay table
====== ========================== ====== ============ ==================================================

2.1 Size-dependent reset values
...............................

The reset values that depend on the build size are given below. Each one is chosen so that the
reduced-size testbench runs without writing it. Network, binding and ring settings reset to zero
and are always written by software.

======================== ================================== ============ ==========
Register                 Rule                               Reduced      Full
======================== ================================== ============ ==========
ROB_BEAM_TIMEOUT         beams x channels x 32              0x00008000   0x00100000
MEM_SUBBAND_BASE_LOW     size of the input ring             0x00040000   0x00800000
MEM_RING_BLOCKS          K = max delay + 8, max delay       0x00000810   0x00004048
OUT_VETO_BEAMS           beams / 2                          0x00000002   0x00000010
OUT_DECIDE_DEADLINE      beams x channels x 64              0x00010000   0x00200000
BUILD                    see table 2.2                      0x03100804   0x03802020
======================== ================================== ============ ==========

The throughput size has 4 beams and 1,024 channels, so its values follow the same rules.

2.2 BUILD
.........

BUILD describes the build, as listed below. The option bits show the ENABLE_COINCIDENCE and
ENABLE_ZERO_DM parameters of the build (both 1 in the default build).

====== ============ =========================================
Bits   Field        Content
====== ============ =========================================
7:0    BEAMS        number of beams
15:8   SUBBANDS     number of subbands (channels / 32)
23:16  GROUPS       fine-trial groups (trials / 8), 128 reads as 0x80
24     COINCIDENCE  coincidence veto and trigger built
25     ZERO_DM      zero-DM filter built
====== ============ =========================================

2.3 STATUS
..........

STATUS shows live state, as listed below. Bits 3 and 8 reset to 0 and rise when the clears after
reset end (section 10).

==== ================ ========================================================
Bit  Field            Content
==== ================ ========================================================
0    FATAL            fatal error input from pmt_mem
1    COMMIT_PENDING   a commit is waiting for its block
2    CURRENT_BANK     bank of the committed search settings and tables
3    COUNTERS_READY   the counter clear after reset has finished
4    PLAN_BUSY        the inactive FDMT plan bank is still in use
5    DELAY_BUSY       the inactive delay-table bank is still in use
6    PLAN_ERROR       pmt_sb1 reports a load error
7    DELAY_ERROR      pmt_sb2 reports a load error
8    READY            every unit has cleared its RAMs after reset (section 10)
9    BANK_BUSY        the bank that a commit replaces is still in use
                      (section 4.2)
==== ================ ========================================================

2.4 COMMIT_CONTROL
..................

COMMIT_CONTROL starts a commit and shows its state, with the fields below.

==== ============== ====== ====================================================================
Bit  Field          Access Content
==== ============== ====== ====================================================================
0    START          WO/RO  write 1 to start a commit; reads 1 while the commit is pending
1    NEW_EPOCH      WO/RO  taken with an accepted START; reads the value of the last commit
2    CURRENT_BANK   RO     bank in use (same as STATUS.CURRENT_BANK)
==== ============== ====== ====================================================================

A write without START changes nothing.

2.5 Search settings
...................

Each bank holds six registers at the offsets below from its base (0x0200 for bank 0, 0x0220
for bank 1), and offsets 0x18 and 0x1C are not mapped. Both banks reset to the values shown. The
meaning of each field is given in the part of the unit that uses it. Thresholds are signed S/N
values with 7 fraction bits, so 0x0380 is 7.0.

====== ================ ====== ============================================= ============
Offset Register         Bits   Field                                          Reset
====== ================ ====== ============================================= ============
0x00   NORMALIZE        3:0    mean_shift                                     6
                        7:4    variance_shift                                 6
                        14:8   clip_level                                     127
                        16     zero_dm_enable                                 0
0x04   THRESHOLDS       15:0   candidate_threshold                            0x0380
                        31:16  trigger_threshold                              0x0500
0x08   DETECT           7:0    min_valid_fraction (1/256 steps)               128
                        11:8   baseline_shift                                 4
                        13:12  hold_limit                                     0
0x0C   CLUSTER          15:0   cluster_trial_gap                              8
                        23:16  cluster_time_gap                               8
0x10   INITIAL_VARIANCE 31:0   initial_variance (U16.16)                      0x01000000
0x14   DETECT_RESET     15:0   mean_reset (signed, 11 fraction bits)          0
                        31:16  variance_reset (8 fraction bits)               1025
====== ================ ====== ============================================= ============

The six registers of a bank therefore reset to 0x00007F66, 0x05000380, 0x00000480, 0x00080008,
0x01000000 and 0x04010000.

The reset values suit a short test run. For a survey, software is expected to write the settings
below to both banks, and the search targets are measured with them (``make sensitivity``). The
statistics then follow the data over about 1,024 spectra in normalization and about 256 blocks in
the boxcars, which is long against the widest box of 64 samples.

=================  ============  ============================================================
Field              Survey value  Reason
=================  ============  ============================================================
mean_shift         10            channel mean over about 1,024 spectra (134 ms)
variance_shift     10            channel variance over the same span
baseline_shift     8             trial baseline and variance over about 256 blocks (1.07 s)
hold_limit         2             a box of 64 samples spans at most three blocks, so the two
                                 blocks before the one holding its end keep their statistics
initial_variance   0x00900000    144.0, a standard deviation of 12 codes, near that of the
                                 8-bit input, so a seeded channel starts close to its gain
=================  ============  ============================================================

The channel mask of each bank is a search setting as well. Word w of bank b sits at
0x0600 + 0x80 b + 4 w, for w from 0 to channels / 32 - 1 (7 at the reduced size, 31 at full size),
and bit i of word w masks channel 32 w + i. Words beyond the last are not mapped. The mask resets
to 0, so every channel is used.

2.6 Binding table
.................

Entry n of the binding table (n = 0 to 15) sits at 0x0400 + 16n and has the four registers
below. Every field resets to 0, so no beam is admitted until software writes the table.

====== ============ ====== ================================================
Offset Register     Bits   Field
====== ============ ====== ================================================
0x0    MAC_LOW      31:0   source MAC bits 31:0
0x4    MAC_HIGH     15:0   source MAC bits 47:32
0x8    VID          11:0   VLAN ID
0xC    BEAMS        7:0    first beam
                    15:8   last beam
                    31     VALID
====== ============ ====== ================================================

3. Interrupts
-------------

Each interrupt source sets its bit in IRQ_STATUS. The output ``irq`` is high while any bit of
IRQ_STATUS and IRQ_ENABLE is set in both, and it is a level. The sources are given below.

==== ============= ===========================================================================
Bit  Name          Set when
==== ============= ===========================================================================
0    RECORDS       pmt_dma requests an interrupt (records available, after coalescing)
1    LOG           an entry is written into the error log
2    LOG_OVERFLOW  an entry is dropped because the error log is full
3    FATAL         in every cycle in which the fatal error input from pmt_mem is high
4    COMMIT        a commit has been applied (section 4.2)
5    TABLE_ERROR   the load error of either table rises
6    ECC           a double-bit error is reported by a scrub port or found in a counter word
7    REJECT        a register write or a commit is rejected
==== ============= ===========================================================================

A 1 written to an IRQ_STATUS bit clears it. When a source sets a bit in the same cycle as the write
that clears it, the bit stays set, so no event is lost. FATAL therefore stays set for as long as the
fatal error input is high. IRQ_FORCE sets bits for driver tests in the same way as a source.

4. Configuration
----------------

4.1 Settings that apply at once
...............................

The network settings, the binding table, the reorder, DRAM and output settings and the ring
registers drive their units directly and apply in the cycle after the write. A binding entry is
written one register at a time, so software clears VALID before it changes an entry in use and
sets VALID last. The DRAM ring geometry is changed only while no traffic flows.

4.2 Banks and commit
....................

The search settings and both delay tables exist in two banks. CURRENT_BANK names the bank in use,
and the other bank is the inactive bank, which software edits. A commit makes the inactive bank
current from a given block onward. The steps are:

1. Software writes the settings of the inactive bank and loads its tables through the windows.
2. Software writes COMMIT_BLOCK and then COMMIT_CONTROL with START (and NEW_EPOCH when a table or
   the band has changed).
3. pmt_csr raises ``commit_pending`` and drives ``commit_block`` and ``commit_new_epoch``.
4. pmt_rob stamps every slot token with a bank. The bank of a token of block b is the
   inactive bank while ``commit_pending`` is high and b is at or after ``commit_block``, and
   ``current_bank`` otherwise. Block numbers are compared in serial arithmetic over 27 bits, so a
   block number already passed applies at the next block boundary. A block that a beam has begun
   when ``commit_pending`` rises keeps ``current_bank`` to its end, so the bank of a beam changes
   only at a block boundary. When NEW_EPOCH is set, the first block of every beam that gets the new
   bank starts a new epoch.
5. Once every beam's next slot lies after slot ``commit_block`` x 32 and outside a block begun under
   the old bank, pmt_rob raises ``commit_passed`` for one cycle. In the next cycle ``current_bank`` has flipped, ``commit_pending`` is low, IRQ_STATUS.COMMIT
   is set and the CSR counter COMMIT_DONE counts.

After the flip, the old bank (the one that was current when the commit was accepted) is the
inactive bank, but work already in flight still uses it. STATUS.BANK_BUSY is set when a commit is
accepted and stays set until nothing of the old bank is left in the pipeline. It never clears
before the flip, and it resets to 0.

pmt_csr follows the work of each bank through the ports that it observes, and a count per bank
holds what is in the pipeline:

* A slot token is in the pipeline from the first cycle in which pmt_rob presents it
  (``slot_valid`` high), under the bank of its ``bank`` field. It leaves when pmt_nrm hands the
  last beat of its spectrum to pmt_mem (``valid``, ``ready`` and ``last`` high), unless that
  spectrum starts a beam-block.
* A spectrum starts a beam-block when its sequence index (sequence modulo 32) is 0, when it carries
  ``epoch_start``, or when it is the first spectrum of its beam after reset. The slot then stays in
  the pipeline as that beam-block, under the bank of this spectrum.
* A beam-block leaves when pmt_cnd retires it (``block_retired`` with its ``retired_bank``). It also
  leaves when the next beam-block of its beam starts before it has reached sequence index 31,
  because pmt_mem abandons such a partial beam-block and never passes it to stage 1.

The count covers every unit that reads a bank. pmt_nrm reads the search settings of a slot until
it hands over the last beat of the spectrum. pmt_sb1 and pmt_sb2 read the tables of a beam-block,
and pmt_box and pmt_cnd its search settings, before pmt_cnd retires it. An abandoned partial
beam-block is the only one that never retires. The count relies on the order that pmt_rob keeps
(Reorder, section 7.2). The spectra of a beam reach pmt_mem in sequence, and every new epoch starts
with ``epoch_start``, so pmt_mem never meets a break in sequence (DRAM ring manager, section 6.1)
and starts and abandons exactly the beam-blocks counted here.

The old bank is drained in cycle c when ``commit_pending`` is low in cycle c and, at the end of
cycle c, pmt_rob presents no slot token of the old bank and the count of the old bank is zero. The
ports are registered inside pmt_csr, so BANK_BUSY reads 0 from cycle c + 3 on. After the flip
pmt_rob stamps every new token with the new bank, so a beam-block that arrives after the lock has
cleared never uses the old bank and does not set BANK_BUSY again.

Retirements of the committed bank do not clear BANK_BUSY, even when every beam has retired one.
A resynchronization back below COMMIT_BLOCK while the commit is pending makes a beam send
beam-blocks of the old bank after beam-blocks of the committed bank, so such a retirement does not
show that the old bank is free.

When the stream stops after a flip, BANK_BUSY clears once the last beam-block of the old bank has
retired, so software can load the inactive bank between observations without a core reset. Note
that a beam-block belongs to the bank of its first spectrum. If the stream stops in the middle of a
beam-block that started under the old bank, which can happen when COMMIT_BLOCK was already passed
at the commit, the old bank stays locked until that beam-block completes or the core is reset. In
addition, pmt_sb1 and pmt_sb2 show on ``bank_busy`` of their table ports (PLAN_BUSY and
DELAY_BUSY) while a token accepted by them uses the inactive bank.

4.3 Rejected writes
...................

The writes below are rejected. A rejected write changes nothing, returns SLVERR, sets
IRQ_STATUS.REJECT, counts in CSR counter WRITE_REJECTED (or COMMIT_REJECTED) and logs an entry.

* A write to a register or channel mask word of the current search bank.
* A write to a register or channel mask word of the inactive search bank, or to either table
  window, while a commit is pending (the bank is about to become current) or while BANK_BUSY,
  PLAN_BUSY or DELAY_BUSY is set (the bank is still in use). A window write checks BANK_BUSY and
  the busy bit of its own table.
* A window write while STATUS.READY is 0 (the table RAMs are still being cleared).
* A window write whose four strobes are not all set.
* COMMIT_CONTROL with START while a commit is pending, or while BANK_BUSY, PLAN_BUSY or DELAY_BUSY
  is set.

A write to COMMIT_BLOCK during a pending commit is accepted and changes ``commit_block`` at once,
so software writes COMMIT_BLOCK only while no commit is pending. Settings of the current bank are
never changed, so a commit never lands on a half-written bank. Software edits the new inactive bank
once BANK_BUSY is clear after IRQ_STATUS.COMMIT.

5. Table loading
----------------

The FDMT plan of pmt_sb1 and the stage-2 delay table of pmt_sb2 are loaded into their inactive bank
through 16 KB windows. A write at window offset w (a multiple of 4) with page p writes table word
address p x 4096 + w / 4, which gives 65,536 words per table. The write leaves on the table port as
one cycle of ``write_valid`` with ``write_bank`` set to the inactive bank, and the unit takes it in
that cycle. A window write is rejected by the register block (section 4.3) and does not reach the
unit while STATUS.READY is 0. ``active_bank`` on both table ports equals CURRENT_BANK. The words and their check are
defined in the part of each unit. A load error reported by the unit is shown in STATUS, sets
IRQ_STATUS.TABLE_ERROR when it rises, counts and logs. Reads of the windows return 0.

6. Counters
-----------

6.1 Counter index
.................

Every unit has a count port with local counter ids 0 to 31, each counted per beam. The counters
are 32 bits wide and wrap. Software selects a counter with COUNTER_INDEX and reads it from
COUNTER_DATA. The fields of COUNTER_INDEX are listed below.

====== ================ ===========================================================
Bits   Field            Content
====== ================ ===========================================================
7:0    BEAM             beam (0 for counters that have no beam)
12:8   ID               local counter id, defined in the part of each unit
19:16  UNIT             unit number (table 6.2)
31     AUTO_INCREMENT   each read of COUNTER_DATA advances BEAM, then ID, then UNIT
====== ================ ===========================================================

With AUTO_INCREMENT set, BEAM counts up to the number of beams less one, then returns to 0 and
ID advances. After ID 31, ID returns to 0 and UNIT advances, and after unit 11 UNIT returns to 1.
A read with BEAM at or above the number of beams, ID above 31 or UNIT outside 1 to 11 returns 0 with
SLVERR. The unit numbers are those of the error log and are listed below.

==== ======= ==== =======
Unit Name    Unit Name
==== ======= ==== =======
1    pmt_ing 7    pmt_box
2    pmt_rob 8    pmt_cnd
3    pmt_nrm 9    pmt_coi
4    pmt_mem 10   pmt_dma
5    pmt_sb1 11   pmt_csr
6    pmt_sb2
==== ======= ==== =======

6.2 Counter storage and increments
..................................

Each unit has its own counter bank of 32 x beams words in a SECDED RAM, with its own
read-modify-write pipeline, so one increment per cycle from every unit is taken at the same time and
none is lost. Increments of the same counter in consecutive cycles are forwarded inside the pipeline.
A count port increment with an id above 31 is ignored (and caught by an assertion).

Every count port is registered at the register block, so an increment reaches its bank one cycle
after it arrives on the port. A read of COUNTER_DATA is performed in that unit's bank in the first
cycle in which the bank takes no increment or takes an increment of the same counter. The value
returned includes every increment that reached the bank up to and including that cycle, that is
every increment that arrived on the port before it. A read therefore never returns a torn value,
and an increment that meets a read of the same counter is included in it.

6.3 Clear after reset
.....................

The counter RAMs are cleared after reset, one word per cycle in every bank at once, which takes
32 x beams cycles (128 at the reduced size, 1,024 at full size) plus one cycle for every increment
that writes the bank meanwhile. STATUS.COUNTERS_READY rises when
every bank has finished. During the clear, an increment of a word that has already been cleared is
counted normally. An increment of a word not yet cleared is lost and counts in COUNTER_LOST, which
only a reset clears. A read of COUNTER_DATA waits until the clear has finished.

6.4 Counter words with errors
.............................

A single-bit error found by a read or an increment is corrected and written back. A word with a
double-bit error is restarted: an increment writes 1, and a read returns 0 with SLVERR and
writes 0. Both
count in CSR counter COUNTER_RESTARTED, set IRQ_STATUS.ECC and log an entry.

6.5 Counters of the register block
..................................

The register block counts its own events under unit 11, beam 0, with the ids below. These events
are gathered in small accumulators and enter the bank one per cycle.

===== ===================== =====================================================================
Id    Name                  Counts
===== ===================== =====================================================================
0     WRITE_REJECTED        rejected register and window writes
1     COMMIT_REJECTED       rejected commits
2     PLAN_LOAD_ERROR       rising edges of the plan table load error
3     DELAY_LOAD_ERROR      rising edges of the delay table load error
4-10  ECC_CORRECTED         single-bit corrections by scrub port: nrm, rob, sb1, sb2, box, cnd, csr
11-17 ECC_UNCORRECTABLE     double-bit detections by scrub port, same order (csr includes log reads)
18    COUNTER_RESTARTED     counter words restarted after a double-bit error
19    COMMIT_DONE           commits applied
20    ECC_CORRECTED_COI     single-bit corrections by the scrub port of pmt_coi
21    ECC_UNCORRECTABLE_COI double-bit detections by the scrub port of pmt_coi
===== ===================== =====================================================================

7. Error log
------------

7.1 Entry format
................

The error log is a FIFO of 32 entries. Each entry has a unit, an 8-bit code, a beam and a 32-bit
info word, and it is read through LOG_HEAD and LOG_INFO, whose fields are listed below. The codes
and the meaning of the info word are defined in the part of each unit.

========= ====== ======== =======================================
Register  Bits   Field    Content
========= ====== ======== =======================================
LOG_HEAD  7:0    BEAM     beam of the event
LOG_HEAD  15:8   CODE     event code of the unit
LOG_HEAD  19:16  UNIT     unit number (table 6.2)
LOG_HEAD  31     VALID    the log holds an entry; all other bits are 0 when clear
LOG_INFO  31:0   INFO     info word of the oldest entry
========= ====== ======== =======================================

Software reads LOG_HEAD and LOG_INFO and then writes LOG_POP. A read never removes an entry.

The entries are kept in a SECDED RAM of 32 words, and the two oldest are held in flops, so the
head changes in the cycle after LOG_POP. The RAM is cleared in the 32 cycles after reset, which end
well within the counter clear, and no entry enters the log meanwhile (section 7.2). The scrub tick
reaches this RAM as well. A single-bit error is corrected when the entry is read. An entry read
with a double-bit error is delivered as read, and the error counts and reports like a double-bit
scrub report of the register block (section 8).

7.2 Arbitration and overflow
............................

Each of the ten unit log ports enters through a one-entry register, whose ``ready`` is high while
it is empty, so neither ``valid`` nor ``ready`` passes through the arbiter, and a unit port takes
at most one entry every other cycle. The ten registers and the register block's own entries are
served round-robin, one entry per cycle, so a registered entry waits at most ten cycles. During the
clear of the log RAM after reset none is served, and the entries wait in their registers. An entry is
always taken from the served register. If the log is full in that cycle, even if LOG_POP is
written in the same cycle, the entry is dropped, LOG_OVERFLOW counts it (saturating at 0xFFFFFFFF)
and IRQ_STATUS.LOG_OVERFLOW is set. Any write to LOG_OVERFLOW clears it, and an entry dropped in
the cycle of that write counts after the clear (LOG_OVERFLOW then reads 1). LOG_OVERFLOW also adds
the entries that pmt_coi reports on its log_dropped output (up to three per cycle), which never
reached its log port, and they set IRQ_STATUS.LOG_OVERFLOW in the same way.

7.3 Log codes of the register block
...................................

The register block logs its own events under unit 11 with the codes below. While an entry of one
code waits for the log, further events of that code are merged into it: the ECC entry ORs its port
mask and the others keep the first info. The counters count every event.

==== ===================== ======================================================
Code Name                  Info word
==== ===================== ======================================================
0x01 WRITE_REJECTED        byte address of the rejected write
0x02 COMMIT_REJECTED       COMMIT_BLOCK at the time of the rejected commit
0x03 TABLE_LOAD_ERROR      0 for the plan table, 1 for the delay table
0x04 ECC_UNCORRECTABLE     bit mask of scrub ports: bit 0 nrm to bit 5 cnd, bit 6 csr, bit 7 coi
0x05 COUNTER_RESTARTED     COUNTER_INDEX form (unit, id, beam) of the restarted word
==== ===================== ======================================================

8. Scrubbing and measurement
----------------------------

With SCRUB_INTERVAL set to n above 0, a scrub tick goes to every scrub port and to the counter RAMs
once every n cycles. Each tick makes every SECDED RAM check one word in a free cycle and write back a
corrected one. Single-bit and double-bit reports count by port (section 6.5), and a double-bit report
sets IRQ_STATUS.ECC and logs. Every correction and every detection counts once, also when several RAMs
of one unit report in the same cycle. The unit then passes its reports on one per cycle, which keeps
up while n is at least the number of its ECC RAMs (four in pmt_rob, two in pmt_nrm and pmt_box). Scrubbing is on at reset (n = 1,024). No tick is sent while
STATUS.READY is 0, and the first tick comes n cycles after READY rises, so the scrubber only reads
words that have been written. Every unit clears its RAMs after reset for this reason (section 10).

MEASURE_CYCLES counts core cycles and MEASURE_BUSY counts cycles in which the stage-2 busy input is
high, both while MEASURE_CONTROL.RUN is 1. Both saturate at 0xFFFFFFFF, and a write with CLEAR set
zeroes both in the next cycle. Stage-2 busy fraction = MEASURE_BUSY / MEASURE_CYCLES. Software clears
RUN before it reads the pair, so the two values belong to the same interval.

9. Ports
--------

The ports of pmt_csr are listed below. The AXI4-Lite ports are those of the top level without the
clock and reset.

====================== ========= ============================== ==================================
Port                   Direction Type                           Content
====================== ========= ============================== ==================================
clk, reset             in        logic                          core clock, synchronous reset
s_axil_*               in/out    flat AXI4-Lite                 register access
irq                    out       logic                          interrupt, level
cfg_network            out       cfg_network_t                  network settings
bindings               out       binding_t [16]                 binding table
cfg_reorder            out       cfg_reorder_t                  reorder settings
cfg_search             out       cfg_search_t [2]               search settings by bank
cfg_memory             out       cfg_memory_t                   DRAM geometry
cfg_output             out       cfg_output_t                   coincidence and ring settings
commit_pending         out       logic                          a commit waits for its block
commit_block           out       block_t                        block of the pending commit
commit_new_epoch       out       logic                          the commit starts a new epoch
current_bank           out       logic                          bank in use
commit_passed          in        logic                          one cycle: the commit has landed
plan_table             loader    pmt_table_if                   FDMT plan table of pmt_sb1
delay_table            loader    pmt_table_if                   delay table of pmt_sb2
count_<unit>           sink      pmt_count_if                   ing rob nrm mem sb1 sb2 box cnd coi dma
log_<unit>             sink      pmt_log_if                     same units
scrub_<unit>           requester pmt_scrub_if                   nrm rob sb1 sb2 box cnd coi
fatal_error            in        logic                          fatal error from pmt_mem, level
rams_cleared           in        logic                          every unit has cleared its RAMs
block_retired          in        logic                          one cycle: pmt_cnd ended a beam-block
retired_beam           in        beam_t                         beam of that beam-block
retired_bank           in        logic                          bank of that beam-block
slot_valid             in        logic                          ``valid`` of the slot port (pmt_rob)
slot_ready             in        logic                          ``ready`` of the slot port (pmt_nrm)
slot_bank              in        logic                          ``bank`` of the presented slot token
spectrum_valid         in        logic                          ``valid`` of the spectrum port (pmt_nrm)
spectrum_ready         in        logic                          ``ready`` of the spectrum port (pmt_mem)
spectrum_last          in        logic                          ``last`` of the spectrum port
spectrum_beam          in        beam_t                         ``beam`` of the spectrum
spectrum_index         in        sample_index_t                 ``seq`` modulo 32 of the spectrum
spectrum_epoch         in        logic                          ``epoch_start`` of the spectrum
spectrum_bank          in        logic                          ``bank`` of the spectrum
stage2_busy            in        logic                          stage 2 busy in this cycle
dma_interrupt          in        logic                          one cycle: pmt_dma interrupt request
ring_producer          in        logic [31:0]                   producer index from pmt_dma
ring_consumer          out       logic [31:0]                   RING_CONSUMER to pmt_dma
====================== ========= ============================== ==================================

The scrub reports, ``rams_cleared`` and ``stage2_busy`` are registered on entry, so each of them
takes effect one cycle after the unit drives it.

10. Reset
---------

A core reset returns every register to its reset value, empties the error log, clears any pending
commit, sets CURRENT_BANK to 0, clears BANK_BUSY and the in-flight counts of both banks and starts the
counter clear. The configuration
outputs show the reset values from the first clock edge in reset. The log ports do not raise
``ready`` from the second cycle of reset to the first cycle after it (Interface Specification, section 2), and the table ports
do not write during reset. There is no other clock domain in pmt_csr.

Every unit clears its SECDED RAMs after a core reset, one word per cycle, and takes no input until
its clear has ended, so that no word is read before it is written. The clears run in parallel from
the first cycle after reset and last the number of cycles given below. The counter clear also takes
one cycle more for every increment made meanwhile (section 6.3).

========== =========================================== ======================= ========= =========
Unit       RAMs                                        Cycles                  Reduced   Full
========== =========================================== ======================= ========= =========
pmt_csr    counter banks, error log                    32 x beams              128       1,024
pmt_nrm    statistics, spectrum buffer                 beams x channels / 2    512       16,384
pmt_sb1    plan table (two copies), tiles, work        2 x PLAN_DEPTH          6,144     24,576
pmt_sb2    delay table (two copies), window cache      larger of 2GS and 8S    256       8,192
pmt_box    history, statistics                         beams x trials x 16     8,192     524,288
pmt_cnd    saved cluster tables                        beams x 16              64        512
========== =========================================== ======================= ========= =========

At the throughput size the pmt_box clear takes 65,536 cycles. STATUS.READY rises at most four
cycles after the longest clear has ended (``rams_cleared`` high and the counter clear done), and it
stays high until the next core reset. Traffic may start at once after
reset: the units hold their inputs until they are ready. Table window writes are rejected until
READY is 1 (section 4.3).
