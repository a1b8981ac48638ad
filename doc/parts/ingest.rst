Ingest (pmt_ing)
================

1. Design
---------

pmt_ing takes the 64-bit AXI4-Stream of the 25GbE MAC, moves it into the core
clock domain through an asynchronous FIFO, parses Ethernet, 802.1Q, IPv4, UDP
and the beamformer header at one word per core cycle, admits the packet
against the binding table and hands the channel bytes of admitted packets to
pmt_rob. The parser never stalls. It reads the FIFO whenever a word is
available, because the core clock (400 MHz) is faster than the MAC clock
(390.625 MHz), so the FIFO never fills in operation.

Every frame ends in exactly one outcome: it is accepted, or it is dropped
for the first reason of section 4 that applies, or it is truncated. Each
outcome increments one counter. Drops and faults are also written to the error
log. The one exception is a frame that a reset removes from the FIFO before any
of its words has reached the parser (section 7).

The admission decision is made when the header is complete (frame word 7), so
pmt_rob learns beam, channel block and sequence before the first payload word.
The FCS result and the frame length are known only at the end of the frame,
where ``good`` reports them.

2. Ports
--------

The ports of pmt_ing are listed in the table below. Interface signals are
defined with their interfaces.

======================  =========  =========  =============================================
Port                    Direction  Clock      Meaning
======================  =========  =========  =============================================
mac_clk                 in         .          MAC stream clock
mac_reset               in         mac_clk    synchronous reset, active high
s_axis_mac_tvalid       in         mac_clk    AXI4-Stream TVALID
s_axis_mac_tready       out        mac_clk    AXI4-Stream TREADY
s_axis_mac_tdata[63:0]  in         mac_clk    frame byte 8k+i in bits 8i+7:8i of beat k
s_axis_mac_tkeep[7:0]   in         mac_clk    byte enables, contiguous from bit 0
s_axis_mac_tlast        in         mac_clk    last beat of a frame
s_axis_mac_tuser[0:0]   in         mac_clk    FCS error, meaningful on the last beat only
clk                     in         .          core clock
reset                   in         clk        synchronous reset, active high
cfg_network             in         clk        station MAC, station IP, UDP port, port VID
bindings                in         clk        binding table, BINDING_ENTRIES entries
pkt                     source     clk        pmt_pkt_if, admitted packets
count                   source     clk        pmt_count_if, counter increments
log                     source     clk        pmt_log_if, error-log events
======================  =========  =========  =============================================

Configuration and bindings apply at once. A frame is checked against the
values present in the few cycles after its header is complete.

3. Frame format
---------------

The frame is delivered without FCS. A frame is untagged when bytes 12 and 13
are not 0x81 0x00, and tagged otherwise, in which case bytes 14 and 15 are the
tag control information and every later field moves by four bytes. With the
offset o = 0 (untagged) or o = 4 (tagged), the fields that are checked lie at
the byte positions below. Multi-byte fields are big endian.

==========  ======  =====================================================
Byte        Bytes   Field
==========  ======  =====================================================
0           6       destination MAC
6           6       source MAC
12          2       TPID 0x8100 when tagged
14          2       TCI when tagged (VID in bits 11:0)
12+o        2       EtherType
14+o        1       IPv4 version (bits 7:4) and IHL (bits 3:0)
16+o        2       IPv4 total length
20+o        2       IPv4 flags and fragment offset
23+o        1       IPv4 protocol
14+o        20      IPv4 header, covered by the header checksum
30+o        4       IPv4 destination address
36+o        2       UDP destination port
38+o        2       UDP length
42+o        2       beamformer magic
44+o        1       beamformer version
46+o        2       beam
48+o        2       channel block
50+o        4       spectrum sequence
54+o        2       channel count
58+o        256     channel bytes, channel (256 x block + i) in byte 58+o+i
==========  ======  =====================================================

The source ports, the IPv4 identification, TTL and source address, the UDP
checksum, the beamformer flags and reserved bytes, and the PCP and DEI bits of
the tag are ignored.

The frame length is 8 x (beats before the last) + the number of ones in TKEEP
of the last beat, saturating at 65,535. A frame is well formed in length when
every beat but the last has TKEEP = 0xFF, the last beat has TKEEP contiguous
from bit 0 with at least one byte, and the length is 314 (untagged) or 318
(tagged).

4. Checks and precedence
------------------------

The classified VID is the port VID (cfg_network.port_vid) for an untagged frame
and for a tagged frame whose VID is 0 (priority-tagged), and the VID of the tag
otherwise. The checks are applied in the order of the next table, and a frame
is counted under the first one that fails. A frame that passes them all is
accepted.

=====  ==================  ====================================================================
Order  Counter             Fails when
=====  ==================  ====================================================================
1      FCS                 TUSER[0] is set on the last beat
2      LENGTH              the frame is not well formed in length (section 3)
3      DESTINATION_MAC     the destination MAC differs from cfg_network.station_mac
4      ETHERTYPE           the EtherType at 12+o is not 0x0800 (a second tag fails here)
5      VID_RESERVED        the classified VID is 4095
6      IP_HEADER           version is not 4, IHL is not 5, total length is not 300, the
                           more-fragments bit (bit 13) is set, the fragment offset (bits 12:0)
                           is not 0, or the protocol is not 17
7      IP_CHECKSUM         the ones' complement sum of the ten 16-bit words of the IPv4
                           header, with end-around carry, is not 0xFFFF
8      IP_DESTINATION      the destination address differs from cfg_network.station_ip
9      UDP                 the destination port differs from cfg_network.udp_port, or the UDP
                           length is not 280
10     BEAMFORMER_HEADER   magic is not 0x5046, version is not 1, beam is not below
                           NUM_BEAMS, channel block is not below CHANNEL_BLOCKS, or the
                           channel count is not 256
11     ADMISSION           no binding entry matches (section 5)
=====  ==================  ====================================================================

The reserved flag (bit 15) and DF (bit 14) of the IPv4 flags are ignored.
Because FCS and LENGTH come first, a frame too short to hold a field is never
counted under that field's check.

A truncated frame is counted as TRUNCATED, whatever else is wrong with it. A
frame is truncated when a reset of either domain cuts it (section 7), and the
core side counts one truncated frame for every run of words that arrives
without a frame start.

5. Admission and source moves
-----------------------------

Each binding entry holds valid, vid, source_mac, beam_first and beam_last. An
entry matches a frame when it is valid, its vid equals the classified VID, its
source_mac equals the frame's source MAC and beam_first <= beam <= beam_last.
All entries are compared in parallel, and the lowest-numbered matching entry
is the one that admits the frame. With no match the frame is dropped, so
admission fails closed for any VLAN and source MAC not bound to the beam, as
in "Ethernet Bridging, MAC Learning & VLANs", section "VLAN ingress
classification".

Each beam remembers the entry that admitted its last accepted frame, the way a
bridge remembers the port on which a source was last seen ("Ethernet Bridging,
MAC Learning & VLANs", section "Aging, movement, and MAC flapping"). When an
accepted frame of a beam is admitted by a different entry, the beam's source
has moved. The move is counted and logged, the frame is still accepted, and
the new entry is remembered. The first accepted frame of a beam after reset is
not a move. Only accepted frames (clean FCS and length) are learned. A change
of the binding table does not clear what was learned, so a frame admitted
under a rewritten table by a different entry counts as a move.

6. Packet interface
-------------------

An admitted packet appears on pmt_pkt_if as the sequence below, with the
signals of the interface.

1. ``start`` for one cycle with ``beam``, ``channel_block`` and ``seq`` from
   the beamformer header (beam and channel block truncated to their widths).
   It is given for every frame that continues past frame word 7 (more than 64
   bytes) and passes checks 3 to 11, before FCS and length are known. The
   checks read TDATA of words 0 to 7 whatever TKEEP says.
2. Up to 32 cycles of ``word_valid``, one per payload word. Word j holds
   channel bytes 8j to 8j+7 of the packet, channel byte 8j+k in
   ``word[8k+7:8k]``. A well-formed frame gives exactly 32 words. A frame
   that ends early gives fewer.
3. ``done`` for one cycle on its own, after the last word of the packet, with
   ``good`` set exactly when the frame is counted as ACCEPTED.

``start``, ``word_valid`` and ``done`` are never asserted in the same cycle.
``done`` of one packet always comes before ``start`` of the next. A frame that
was started and is then truncated or found too long ends with ``done`` and
``good`` = 0. Words of frames that were not started never appear. The
interface has no ready, so pmt_rob must take every cycle.

7. Clock domains and resets
---------------------------

Each MAC beat is written into the FIFO together with a start flag, set on the
first beat after a beat with TLAST or after mac_reset. TREADY is high only
while the FIFO write side is out of reset, out of its handshake and has room.
The FIFO holds 16 words.

A reset of either domain empties the FIFO through a handshake between its
two sides. Each side keeps a two-bit Gray phase, which crosses to the other
side in a synchronizer of its own, and advances it by one step only in
answer to the other side. Every crossing therefore changes one bit at a time,
and neither side acts on the order in which two bits arrive. A side runs in
an even phase when it sees the other side in the same phase, and holds in an
odd phase. The steps of a handshake that the MAC side starts are given in the
next table.

====  ==========  ====================================================================
Step  Side        Action
====  ==========  ====================================================================
1     MAC         Stops writing and steps into the odd phase, in the first mac_clk
                  cycle after mac_reset ends.
2     Core        Sees the new phase, holds with its read pointer at zero and steps
                  into the same odd phase. A core reset takes this step by itself.
3     MAC         Sees the core side in its phase, clears the write pointer and steps
                  into the next even phase.
4     Core        Sees that step and the cleared pointer, steps into the same even
                  phase and runs. It leaves its hold only once reset has ended.
5     MAC         Sees the core side in its phase and runs.
====  ==========  ====================================================================

A reset that arrives during a handshake joins it, so no word written before
the last reset of either domain is read once the handshake that follows that
reset has ended. The two phases, the write pointer and the flag that follows
the distance between the phases have no direct reset, because a reset of one
side alone must not put them out of step with the other side. In reset each side takes at most the step into its odd phase, and
from any power-up values the two sides come back into step within the bound
given below. The outcome of each reset alone is given in the next table.

==============  =====================================================================================
Reset           Outcome
==============  =====================================================================================
mac_reset       The MAC side forgets its frame position, so the next beat it accepts starts a
                frame. The core side reads on until the handshake holds it. Words still in the
                FIFO then are lost, and a frame that the core side was parsing is cut and counted
                TRUNCATED (log info 1), and if it was started, pmt_pkt_if shows ``done`` with
                ``good`` = 0.
reset           Every core register returns to its reset value, including the learned binding
                of each beam and the log FIFO, and pmt_pkt_if is idle. The MAC side keeps its
                frame position, so the rest of a frame cut on the stream arrives without a start
                flag. The core side discards it and counts it once as TRUNCATED (log info 0).
==============  =====================================================================================

TREADY is low in every cycle of mac_reset. It is low from the fifth mac_clk
cycle of a core reset at the latest, because the core reset crosses a
synchronizer (make test-ing_frames checks it). Beats accepted before then are
lost with the FIFO contents, and the frame they belong to is counted as
truncated. A frame of which no word has reached the parser when a reset empties
the FIFO is lost without a count.

Counting the first cycle after the last reset of either domain has ended as
cycle 1, TREADY is high again no later than mac_clk cycle 14, which is also no
later than clk cycle 15. It may rise in any cycle up to that bound. The bound
holds when every reset is held for at least four cycles of both clocks and the
clocks run at their nominal rates, from any phase, from any power-up value and
with either bit of a phase up to 2,500 ps late against the other (make
test-common_async_fifo measures it). A beat offered in cycle 1 waits, with
TVALID held, and is accepted in the first cycle in which TREADY is high. After
mac_reset it is written with the start flag set. After a core reset alone it
continues the frame position that the MAC side kept.

8. Counters
-----------

pmt_ing increments the counters below on its pmt_count_if. Counters marked per
beam carry the beam of the beamformer header, and the others carry beam 0.

====  =================  ========  ===============================================
Id    Name               Per beam  Increment
====  =================  ========  ===============================================
0     ACCEPTED           yes       frame accepted
1     TRUNCATED          no        frame truncated (section 4)
2     FCS                no        frame dropped by check 1
3     LENGTH             no        frame dropped by check 2
4     DESTINATION_MAC    no        frame dropped by check 3
5     ETHERTYPE          no        frame dropped by check 4
6     VID_RESERVED       no        frame dropped by check 5
7     IP_HEADER          no        frame dropped by check 6
8     IP_CHECKSUM        no        frame dropped by check 7
9     IP_DESTINATION     no        frame dropped by check 8
10    UDP                no        frame dropped by check 9
11    BEAMFORMER_HEADER  no        frame dropped by check 10
12    ADMISSION          yes       frame dropped by check 11
13    SOURCE_MOVE        yes       accepted frame whose binding entry changed
14    LOG_LOST           no        error-log event lost because the log FIFO was full
====  =================  ========  ===============================================

9. Error log
------------

Events go through a four-entry FIFO to pmt_log_if. When the FIFO is full the
event is lost and LOG_LOST is counted. Frames dropped by DESTINATION_MAC are
not logged, because ordinary broadcast traffic on the port is not a fault.
The log codes equal the counter ids, and the unit field is UNIT_ING. The codes
and their info fields are listed in the next table.

====  =================  =====  ==============================================================
Code  Event              Beam   Info
====  =================  =====  ==============================================================
1     TRUNCATED          0      1 when a FIFO reset cut the frame, 0 when words arrived
                                without a frame start
2     FCS                0      frame length in bits 15:0, bits 31:16 zero
3     LENGTH             0      as code 2
5     ETHERTYPE          0      as code 2
6     VID_RESERVED       0      as code 2
7     IP_HEADER          0      as code 2
8     IP_CHECKSUM        0      as code 2
9     IP_DESTINATION     0      as code 2
10    UDP                0      as code 2
11    BEAMFORMER_HEADER  0      as code 2
12    ADMISSION          beam   classified VID in bits 27:16, source MAC bits 15:0 in bits 15:0
13    SOURCE_MOVE        beam   previous entry in bits 31:24, new entry in bits 23:16, source
                                MAC bits 15:0 in bits 15:0
====  =================  =====  ==============================================================

10. Timing
----------

The parser takes one FIFO word per core cycle. ``start`` comes six cycles after
the cycle in which frame word 7 is read from the FIFO, and payload word j six
cycles after frame word 8+j. The counter increment of a frame comes three
cycles after its last word, and a source move one or more cycles later.
