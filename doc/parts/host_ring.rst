.. =============================================================================
.. host_ring.rst : host ring written by pmt_dma
.. =============================================================================

Host ring (pmt_dma)
===================

pmt_dma writes candidate records into a ring of 32-byte entries in host memory over a 128-bit AXI4
write port. It takes every record that is offered and never stalls the units before it, and it
lends the places of its record FIFO to its source as credits. When the ring or its own FIFO is full
it drops the record and counts it, and the beam's next written record carries the count.

1. Record layout in host memory
-------------------------------

A record is 32 bytes, little endian, with byte 0 at the lowest address. The fields are those of
``record_t`` in the package, with byte 0 in bits 7:0 of the record. The layout is given below.

====== ===== ==================== ======================================================
Bytes  Bits  Field                Content
====== ===== ==================== ======================================================
0-3    32    peak_seq             spectrum sequence of the peak
4-7    32    start_seq            first spectrum of the cluster
8-11   32    end_seq              last spectrum of the cluster
12-13  16    peak_trial           fine trial of the peak
14-15  16    trial_first          lowest trial of the cluster
16-17  16    trial_last           highest trial of the cluster
18-19  16    snr                  peak S/N, signed, 7 fraction bits
20     8     beam                 beam
21     8     width_index          boxcar width index of the peak (0 = 1 sample)
22     8     min_valid_fraction   lowest valid fraction in the cluster (1/256 steps)
23     8     flags                flag bits (table below)
24-25  16    coincidence_count    beams with an event in the peak bin
26-27  16    drop_count           this beam's records dropped before this one (section 3)
28-29  16    member_count         events in the cluster
30-31  16    record_sequence      record sequence number of the beam
====== ===== ==================== ======================================================

pmt_dma passes every field through unchanged except ``drop_count`` and flag bit 5, which it
writes itself. The flag bits are listed below. Bits 0 to 4 and 6 are set by the units before pmt_dma and
are described in their parts.

==== ============= ========================================================
Bit  Name          Meaning
==== ============= ========================================================
0    CONTINUATION  the cluster continues one that had already closed
1    VETOED        vetoed by the coincidence test
2    TRIGGERED     a trigger message was sent for this cluster
3    SATURATED     the S/N saturated
4    TABLE_FULL    the beam's cluster table was full since its last record
5    DROPS         drop_count is not zero
6    COUNT_UNKNOWN the coincidence count could not be read
7    --            0
==== ============= ========================================================

Bytes 0 to 15 travel in the first beat of the burst and bytes 16 to 31 in the second, with byte
0 of each beat on ``wdata[7:0]``.

2. Ring protocol
----------------

Software sets RING_BASE_LOW, RING_BASE_HIGH and RING_CONSUMER (to 0) and then writes RING_ENTRIES
with the number of entries N. Entry i of the ring lies at base + 32i. The base is aligned to 32
bytes (its five low bits are ignored), so a record never crosses a 4 KB boundary.

The producer index P (RING_PRODUCER) is the entry that the next completed record will fill, and the
consumer index C (RING_CONSUMER) is the entry that software will read next. Software owns entries C
up to P - 1 (modulo N) and hands them back by advancing C. The ring is full when one more record
would make P equal to C, so at most N - 1 records wait in the ring. Software writes C only with
values below N.

Each record is one AXI4 burst: ``awlen`` 1, ``awsize`` 4 (16 bytes), ``awburst`` INCR, two W beats
with every strobe set and ``wlast`` on the second. Up to eight bursts can be outstanding, and the B
responses return in order because the port has no ID. P advances by one, wrapping at N, when the B
response of a record arrives, so a record is in host memory before software can see it. A B
response that arrives with no write outstanding is ignored. The AW and W
channels are independent: AW may lead or follow the first W beat.

The ring is off while RING_ENTRIES is 0. Every record offered then is dropped and counted as a
DISABLED drop. When RING_ENTRIES is 0 and no write is outstanding, P and the issue index are set to 0.
To move or resize the ring, software writes RING_ENTRIES to 0, waits until RING_PRODUCER reads 0,
and then programs the ring again. A change of base or size while the ring is on is not supported.

3. Record path and drop accounting
----------------------------------

Records enter a FIFO of 16 records (RECORD_CREDITS). ``record.ready`` is high in every cycle except
from the second cycle of reset to the first cycle after it (Interface Specification, section 2), so
a record is taken in every cycle in which it is offered. A record offered while the FIFO is full is
dropped (FIFO_FULL drop). The FIFO does not take a record in a cycle in which it is full, even if it
sends one in the same cycle.

Each place of the FIFO is lent to the source as a credit. ``record.credit`` gives the number of
records (0 to 2) that, in the cycle before, left the head of the FIFO (sent to the write path or
dropped there) or were dropped at its input, so every record taken returns exactly one credit. A source
that starts with 16 credits after reset, spends one for each record it offers, and offers only while
it holds a credit, never loses a record as a FIFO_FULL drop. pmt_coi paces its records this way
(Coincidence, section 5). In the default build a FIFO_FULL drop is therefore a record that pmt_coi
sent without credit, after its wait for one ended or while its own queues were short of room. Without the coincidence unit, clustering offers its records without credit.

The record at the head of the FIFO is handled in this order:

1. With the ring off, it is dropped (DISABLED drop).
2. If the ring is full, it is dropped at once (RING_FULL drop), so old records never wait for room.
3. Otherwise it is written when the write path can take it, and it waits in the FIFO until then.

A head drop takes one cycle, so a full or disabled ring returns credits as fast as pmt_coi can send
records.

Each beam has a 16-bit drop count, saturating at 0xFFFF, which counts that beam's dropped records of
every kind. When a record of beam b is sent to the write path, its ``drop_count`` field is set to the
beam's drop count and DROPS is set when that count is not zero, and the beam's drop count returns to 0.
A drop of beam b in the same cycle counts towards b's next record. A record's drop count therefore holds
the drops of its beam between the previous record of that beam that was sent and this one. Drops of
one beam never change the records of another.

A record that gets an error response is not written again, and its drops are not counted again. It
counts as a WRITE_ERROR.

4. Interrupt coalescing
-----------------------

pmt_dma counts the records completed (B responses, with or without error) since its last interrupt
request. It raises ``interrupt_request`` for one cycle when that count reaches RING_COALESCE_COUNT (a
value of 0 acts as 1), or when RING_COALESCE_CYCLES is not 0, the count is not 0 and RING_COALESCE_CYCLES
cycles have passed since the first record of the count completed. The count and the timer then
restart from 0, and a record completed in the same cycle belongs to the next count. pmt_csr sets
IRQ_STATUS.RECORDS on each request.

5. Counters and log codes
-------------------------

pmt_dma counts per beam under unit 10 with the ids below.

==== ================== ==================================================
Id   Name               Counts
==== ================== ==================================================
0    RECORDS_WRITTEN    records whose B response was OKAY
1    DROP_RING_FULL     records dropped because the ring was full
2    DROP_FIFO_FULL     records dropped because the FIFO was full
3    DROP_DISABLED      records dropped because the ring was off
4    WRITE_ERROR        records whose B response was SLVERR or DECERR
==== ================== ==================================================

Count events wait in a queue of 16 per kind (drops at the FIFO input, drops at the head, B responses)
and leave on the count port one per cycle, round-robin between the three queues. An event that finds
its queue full is lost and logged with code 0x02 (one entry per loss, or fewer when losses follow
each other before the entry is queued).

The log codes are given below. Log entries wait in a queue of four, and an entry that finds the queue
full is not logged, although its event is still counted.

==== ================== ======================================================================
Code Name               Info word
==== ================== ======================================================================
0x01 WRITE_ERROR        bits 31:30 ``bresp``, bits 29:0 ring index of the record
0x02 COUNT_LOST         counter id of the lost increment
==== ================== ======================================================================

6. Ports
--------

The ports of pmt_dma are listed below.

================== ========= ============================ ===========================================
Port               Direction Type                         Content
================== ========= ============================ ===========================================
clk, reset         in        logic                        core clock, synchronous reset
cfg_output         in        cfg_output_t                 ring base, entries and coalescing
ring_consumer      in        logic [31:0]                 RING_CONSUMER
ring_producer      out       logic [31:0]                 producer index P
interrupt_request  out       logic                        one cycle per interrupt request
record             sink      pmt_record_if                candidate records
record.credit      out       logic [1:0]                  credits returned (section 3)
m_axi_host_*       out/in    flat AXI4 write channels     host memory writes
count              source    pmt_count_if                 counter increments
log                source    pmt_log_if                   error log entries
================== ========= ============================ ===========================================

7. Reset
--------

A core reset empties the FIFO and every queue, clears the drop counts, P, the issue index and the
coalescing state, and abandons outstanding writes. ``record.credit`` is 0 from the second cycle of
reset, and the source restores its credits with the same reset. It is also the reset of the host port's subordinate,
so no response from before the reset arrives after it. During reset ``awvalid``, ``wvalid`` and
``bready`` are low. ``record.ready`` is low from the second cycle of reset to the first cycle after it,
so a record offered in the first cycle after reset is taken one cycle later.
