.. =============================================================================
.. interface.rst : ports, registers and formats of pmt_top
.. =============================================================================

======================================
Piemontite-FRB Interface Specification
======================================

1. Design
=========

Piemontite-FRB (pmt_top) takes 8-bit Stokes-I spectra of 32 beams of 1,024 channels from one 25GbE MAC
stream, dedisperses every beam over 1,024 trials in two stages with its rings in LPDDR5, convolves each trial
with seven boxcars, clusters threshold crossings into candidate records and writes them into a host ring.
The datapath arithmetic is fixed in the Datapath Specification. This document fixes what is seen at the ports
and registers.

Three sizes are built. They are selected by a define and differ only in the numbers given below.

.. list-table:: Build sizes
   :header-rows: 1

   * - Size
     - Define
     - Beams
     - Channels
     - Subbands
     - Fine trials
     - Sweep (samples)
   * - Full
     - none
     - 32
     - 1,024
     - 32
     - 1,024
     - 2,046
   * - Reduced
     - PMT_SIZE_REDUCED
     - 4
     - 256
     - 8
     - 128
     - 254
   * - Throughput
     - PMT_SIZE_THROUGHPUT
     - 4
     - 1,024
     - 32
     - 1,024
     - 2,046

Two parameters of pmt_top leave features out. ENABLE_COINCIDENCE (default 1) keeps the coincidence veto and
the trigger port (section 9), and ENABLE_ZERO_DM (default 1) keeps the zero-DM filter of normalization.
Without the coincidence unit, records go from clustering straight to the host ring and the trigger port
stays idle (TVALID low).

2. Clocks and resets
====================

The block has two clock domains. The MAC stream clock (mac_clk, 390.625 MHz) carries only the write side of
the ingest FIFO. The core clock (clk, 400 MHz) carries every other unit and the DRAM, host, register and
trigger ports. Each domain has its own synchronous active-low reset, which must be held for at least four
cycles of both clocks. reset_n is also ARESETn of the three AXI interfaces.

Each reset is synchronized into the other domain. The ingest FIFO leaves reset only through a handshake in
which both of its pointers return to zero together, so words in flight are discarded and never replayed. The
outcome of a reset of one domain alone is given in the next table.

.. list-table:: Reset of one domain alone
   :header-rows: 1

   * - Reset
     - Effect
   * - mac_reset_n only
     - s_axis_mac_tready is low from the first cycle of reset until the FIFO handshake ends, within the
       bound of Ingest, section 7. The core side discards the words of the frame in flight, counts it as
       truncated and resumes at the next frame start. Core state (windows, statistics, rings, registers) is
       kept.
   * - reset_n only
     - Every core unit returns to its reset state and registers take their reset values. Every AXI manager
       drops its outstanding transactions with the subordinates, which are reset together with it.
       s_axis_mac_tready is low until the FIFO handshake ends (Ingest, section 7), so no MAC word is accepted
       while the core is in reset. Frames in flight are lost and, after release, the parser starts at the
       next frame start.
   * - both
     - As for reset_n.

No port of pmt_top accepts a transfer while the logic behind it is in reset. A transfer in the first cycle
after a reset ends is accepted normally, except on the MAC stream, where a beat offered then is accepted
once the FIFO handshake has ended.

Between units, the ready and valid outputs that reset closes are closed by a flop that follows the core
reset, so that no output of a unit depends on its reset input through logic. This applies to pmt_mem,
pmt_sb1, pmt_sb2, pmt_box, pmt_cnd, pmt_coi, pmt_dma and pmt_csr. The next table gives those outputs in
the cycles around a core reset. The logic of every unit is reset from the first cycle of reset as before.

.. list-table:: Closed unit outputs around a core reset
   :header-rows: 1

   * - Cycle
     - Ready and valid outputs between units
   * - First cycle of reset
     - As in the cycle before
   * - Later cycles of reset
     - Low
   * - First cycle after reset
     - Low
   * - Later cycles
     - As in operation

A transfer between units in the first cycle of reset is lost on both sides, because every core unit is
reset in that cycle. Outputs that come straight from flops cleared by reset, in every unit, also keep
their value in the first cycle of reset. A transfer offered between units in the first cycle after reset
is accepted one cycle later.

After a core reset every unit clears its SECDED RAMs before it uses them, which takes 8,192 cycles at
the reduced size and 524,288 cycles at full size (Registers, section 10). STATUS.READY rises when the
clears have ended. Frames sent earlier are taken and wait inside the block. Table window writes are
rejected until READY is 1, so software polls READY before it loads the tables. Scrubbing is on from
reset and starts once READY is 1.

3. Ports
========

The top level uses flat ports, listed in the following tables. AXI signals follow the AMBA AXI4, AXI4-Lite and
AXI4-Stream protocol specifications.

.. list-table:: Clocks, resets and interrupt
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - mac_clk
     - in
     - 1
     - MAC stream clock
   * - mac_reset_n
     - in
     - 1
     - MAC domain reset, active low, synchronous to mac_clk
   * - clk
     - in
     - 1
     - Core clock
   * - reset_n
     - in
     - 1
     - Core reset, active low, synchronous to clk
   * - irq
     - out
     - 1
     - Level interrupt, high while any enabled interrupt status bit is set

.. list-table:: MAC stream (AXI4-Stream subordinate, mac_clk)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - s_axis_mac_tvalid
     - in
     - 1
     - Beat valid
   * - s_axis_mac_tready
     - out
     - 1
     - Low during either reset and the FIFO handshake, otherwise high
   * - s_axis_mac_tdata
     - in
     - 64
     - Frame bytes, the first byte on the wire in bits 7:0
   * - s_axis_mac_tkeep
     - in
     - 8
     - Byte enables, contiguous from bit 0, all ones except on the last beat
   * - s_axis_mac_tlast
     - in
     - 1
     - Last beat of a frame
   * - s_axis_mac_tuser
     - in
     - 1
     - FCS error, sampled on the last beat

.. list-table:: DRAM (AXI4 manager, clk)
   :header-rows: 1

   * - Port group
     - Width
     - Description
   * - m_axi_dram_aw*: awid, awaddr, awlen, awsize, awburst, awvalid, awready
     - ID 2, address 40
     - INCR bursts of 32-byte beats (awsize 5), never across 4 KB
   * - m_axi_dram_w*: wdata, wstrb, wlast, wvalid, wready
     - data 256
     - Full strobes
   * - m_axi_dram_b*: bid, bresp, bvalid, bready
     - ID 2
     - bready is low in reset and may fall for short waits (section 7)
   * - m_axi_dram_ar*: arid, araddr, arlen, arsize, arburst, arvalid, arready
     - ID 2, address 40
     - INCR bursts of 32-byte beats, never across 4 KB
   * - m_axi_dram_r*: rid, rdata, rresp, rlast, rvalid, rready
     - ID 2, data 256
     - rready is low in reset and may fall for short waits (section 7)

.. list-table:: Host ring (AXI4 manager, write channels only, clk)
   :header-rows: 1

   * - Port group
     - Width
     - Description
   * - m_axi_host_aw*: awaddr, awlen, awsize, awburst, awvalid, awready
     - address 64
     - INCR bursts of 16-byte beats, never across 4 KB
   * - m_axi_host_w*: wdata, wstrb, wlast, wvalid, wready
     - data 128
     - Full strobes
   * - m_axi_host_b*: bresp, bvalid, bready
     - 2
     - bready is always high outside reset

.. list-table:: Trigger stream (AXI4-Stream manager, clk)
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Description
   * - m_axis_trigger_tvalid
     - out
     - 1
     - Beat valid, low in reset and in the build without the coincidence unit
   * - m_axis_trigger_tready
     - in
     - 1
     - Beat ready
   * - m_axis_trigger_tdata
     - out
     - 64
     - Trigger message beat (section 9.6)
   * - m_axis_trigger_tlast
     - out
     - 1
     - Last beat of a message

.. list-table:: Registers (AXI4-Lite subordinate, clk)
   :header-rows: 1

   * - Port group
     - Width
     - Description
   * - s_axil_aw*: awaddr, awvalid, awready
     - address 16
     - Byte address, bits 1:0 ignored
   * - s_axil_w*: wdata, wstrb, wvalid, wready
     - data 32
     - Byte strobes honoured per register
   * - s_axil_b*: bresp, bvalid, bready
     - 2
     - OKAY, SLVERR for a rejected write, DECERR for an address outside the map (Registers, section 1)
   * - s_axil_ar*: araddr, arvalid, arready
     - address 16
     - Byte address
   * - s_axil_r*: rdata, rresp, rvalid, rready
     - data 32
     - OKAY, SLVERR for an uncorrectable counter word, DECERR for an address outside the map (Registers, section 1)

4. Candidate record
===================

Every cluster produces one 32-byte candidate record, written into the host ring. The record is defined by
record_t in the package; byte 0 is bits 7:0 and multi-byte fields are little endian. The layout is given
below, and the field meanings in the Datapath Specification section on clustering.

.. list-table:: Candidate record layout
   :header-rows: 1

   * - Bytes
     - Field
     - Description
   * - 0-3
     - peak_seq
     - Spectrum sequence of the peak sample, at the band's low edge
   * - 4-7
     - start_seq
     - First sequence of the cluster
   * - 8-11
     - end_seq
     - Last sequence of the cluster
   * - 12-13
     - peak_trial
     - Fine trial of the peak
   * - 14-15
     - trial_first
     - Lowest trial in the cluster
   * - 16-17
     - trial_last
     - Highest trial in the cluster
   * - 18-19
     - snr
     - Peak S/N, signed, 7 fraction bits
   * - 20
     - beam
     - Beam number
   * - 21
     - width_index
     - Boxcar width of the peak, 0 to 6 for 1 to 64 samples
   * - 22
     - min_valid_fraction
     - Lowest valid fraction of any member, in units of 1/256
   * - 23
     - flags
     - Bit 0 continuation, 1 vetoed, 2 triggered, 3 saturated S/N, 4 cluster table was full, 5 drops before
       this record, 6 coincidence count unknown
   * - 24-25
     - coincidence_count
     - Beams with events in the peak's bin (0 without the coincidence unit)
   * - 26-27
     - drop_count
     - Records of this beam dropped since its last written record, saturating
   * - 28-29
     - member_count
     - Events in the cluster, saturating
   * - 30-31
     - record_sequence
     - Per-beam count of records produced, modulo 2^16, including dropped ones

5. Beamformer packets
=====================

.. include:: parts/ingest.rst

6. Reorder window
=================

.. include:: parts/reorder.rst

7. DRAM layout and ring protocol
================================

.. include:: parts/memory.rst

8. Host ring
============

.. include:: parts/host_ring.rst

9. Coincidence veto and trigger
===============================

.. include:: parts/coincidence.rst

10. Registers
=============

.. include:: parts/registers.rst

11. Working memories
====================

.. include:: parts/memories.rst
