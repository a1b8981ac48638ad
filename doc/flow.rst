.. =============================================================================
.. flow.rst : synthesis and layout of the units
.. =============================================================================

========================================
Piemontite-FRB Synthesis and Layout Flow
========================================

The block is laid out unit by unit. Each unit of pmt_top (pmt_ing, pmt_rob, pmt_nrm, pmt_mem, pmt_sb1,
pmt_sb2, pmt_box, pmt_cnd, pmt_coi, pmt_dma and pmt_csr) is synthesized and placed as a top of its own,
with its interface ports flattened by the slang front end into ports named after the interface and the signal
(fine.valid, box.snr). Every signal between two units is registered on at least one side, so that the
period can be split between the two units by a fixed boundary budget.

1. Boundary budget
==================

The shares of the 2,500 ps core period (2,560 ps for the MAC stream ports of pmt_ing) are given in the
following table. They are applied by syn/unit.sdc as input and output delays on every port of the unit.

.. list-table:: Port delays of a unit
   :header-rows: 1

   * - Port
     - Maximum delay
     - Minimum delay
   * - Input from another unit
     - 40 % of the period (driving unit)
     - 5 % of the period
   * - Output to another unit
     - 60 % of the period (receiving unit)
     - -5 % of the period
   * - Chip port (m_axi_*, s_axil_*, s_axis_mac_*, m_axis_trigger_*, irq)
     - 30 % of the period
     - 5 % of the period (inputs), -5 % (outputs)

A driving unit must therefore have its output settled 40 % of the period after the clock edge, and a
receiving unit must capture within the remaining 60 %. The minimum delays hold every signal for 5 % of the
period after the edge. Crossings between the core and MAC clocks in pmt_ing are held to one core period,
as in the chip constraints.

The delays of unit-to-unit ports refer to the clock at one register of the unit (the first by name of
those on the core clock), because a neighbouring unit on a balanced chip clock tree launches and captures
with about the same insertion delay. Before the clock tree is built that clock is the ideal edge, so
synthesis and placement see the same budget. Chip ports and the MAC stream ports refer to the ideal edge.
Against the ideal edge a unit-to-unit input would gain the unit's insertion delay for setup and lose it for
hold. With about 250 ps of insertion delay, hold repair then filled every registered input with delay
buffers and stopped at its buffer limit in pmt_coi and pmt_csr.

2. Synthesis
============

Synthesis maps onto the ASAP7 RVT cells at the slow corner, leaves the RAM wrappers (pmt_ram_1r1w,
pmt_ram_sp) that the layout places on macros as black boxes timed as registered macros, and buffers the netlist with OpenROAD
``repair_design`` to a fanout of 20 before timing. Because no wire is timed, every path must keep 15 % of its
period as slack (375 ps at 400 MHz). Constants are driven by tie cells, and wires that Yosys joins inside a
module by an assign get a buffer cell, because the netlist that OpenROAD writes after buffering left such
nets undriven (port bits passed through a submodule of pmt_sb1, pmt_sb2, pmt_mem and pmt_csr). OpenROAD
removes those buffers again before it buffers the netlist, so the cell counts are unchanged. The targets are
listed in the next table.

.. list-table:: Synthesis targets
   :header-rows: 1

   * - Target
     - Top
     - Result
   * - ``make synth-unit UNIT=pmt_box SIZE=reduced``
     - one unit, against the boundary budget
     - cells outside the RAM macros after buffering, flops, memory bits, worst slack, unregistered port bits
   * - ``make synth``
     - every unit at the reduced size, then pmt_top at the reduced and full sizes
     - one table per unit at both sizes, and the unit-to-unit signals that are combinational on both sides

A unit must not exceed 50,000 cells outside the RAM macros after buffering at the reduced size, so that it
lays out on one machine (about 18 GB for 60,000 cells). An output port is registered when a flop or RAM
wrapper drives it through buffers and inverters only. An input port is registered when it reaches only flop
or RAM wrapper inputs through at most one gate, because the library has no enable flop and a load enable or
synchronous reset is a gate in front of D. Both targets fail on a timing miss, a unit over budget, a signal
between units that is registered on neither side, or a missing report section.

3. Layout
=========

``make pnr`` runs the OpenROAD flow on every block at the reduced size from syn/config.mk and
syn/unit.sdc: the eight units within the cell budget whole, and pmt_mem, pmt_sb1 and pmt_box as their
layout partitions (below). PNR_UNITS picks the blocks and PNR_TARGETS the flow stages (``synth floorplan``
for a quick check). PNR_JOBS runs go side by side, each with its share of the cores. One run at a time
is the default, because the detailed routing of a block near the cell budget can take most of a 24 GB
machine. RAM wrappers over 4,096 bits are tiled onto the
platform's fakeram7 (one port) and fakeregfile (one read and one write port) macros, whose simulation
models are in rtl/common/macros. A smaller 1R1W wrapper is tiled onto fakeregfile macros as well when its
instance sets MACRO_MIN_BITS below its size, and synthesis then leaves it as a black box too. Blocks whose macros
with their halos would take more than about half of the floorplan at 40 % utilization are placed at a lower
utilization (pmt_box.core and pmt_sb2 at 25 %, pmt_sb1.tiles at 22 %, pmt_sb1.lanes at 23 %, pmt_sb1.core at 24 %), because the
macro placer finds no packing for them otherwise. For the 184 macros of pmt_sb1.lanes it found none at 23 % either. Setup and hold are checked at the WC and BC corners. Hold is repaired after CTS and global routing with a margin of
50 ps, because the routed wires can take back more than 20 ps of what was repaired on estimated ones, and
setup with a margin of 40 ps for the same reason. Macros keep a halo of 4 um, of which 2 um is a placement
blockage, so rows remain between macros that the macro placer packs edge to edge. With a 2 um halo the tie
cells of unused macro inputs could not be legalized between them.

The wrappers rely on a macro keeping its read data while its read enable is low, as the models in
rtl/common/macros do. The platform's own Verilog models of fakeram7 and fakeregfile drive the output
unknown when not read, so the memories that replace the platform macros on a chip must hold their read
data until the next read.

A unit passes when every net is routed, the router reports no DRC violation, and neither corner has negative
setup or hold slack. The flow's final report also checks that every instance reaches the power grid, and a
run that fails that check writes no final figures and fails too. syn/pnr_check.sh prints, for each unit, the cells, area, utilization, power, DRC count
and the setup and hold WNS and TNS of each corner, and fails on a missing figure or a failed rule.

Layout partitions
-----------------

A unit over the cell budget is laid out as two or three partitions cut at its submodule boundaries. Each
partition is named after its unit (pmt_box.core) and is given in syn/partitions.tsv by its root instance
(the unit itself, or one of its submodules), the member instances that form it alone, or the instances cut
away from it. syn/partition.tcl cuts the partition out of the elaborated unit in Yosys, in both
``make synth-unit`` and the layout flow:

- A cut instance is removed and its pins become ports named after the instance and the pin
  (g_width_4.u_snr.out_snr). A unit port wired straight to a cut instance is left to that instance's
  partition, so that it does not feed through.
- Member instances move into a module of their own, whose ports take the names of the unit's signals
  (sample_mean, box_count). Bits of a port wire that the rest of the unit drives are tied low.

The partition keeps the unit's module name, so syn/config.mk and syn/unit.sdc apply unchanged and every cut
port gets the boundary budget of section 1. ``make synth-unit UNIT=pmt_box.core`` measures a partition as
it measures a unit, and ``make pnr PNR_UNITS="pmt_box.snr_low pmt_box.snr_high pmt_box.core"`` lays the
partitions out one by one. A signal across a cut must be registered in one of its two partitions, as
between units. The partitions are listed in the following table with the figures of ``make synth-unit``.

.. list-table:: Layout partitions at the reduced size (``make synth-unit``)
   :header-rows: 1

   * - Partition
     - Contents
     - Cells
     - Flops
     - Worst slack
     - Signals across the cut
   * - pmt_box.core
     - pmt_box without the S/N lanes
     - 35,205
     - 4,702
     - 592 ps
     - registered on one side: the sample stage and running sums towards the lanes are flops of this
       partition, and every lane output is a flop of the lane partitions
   * - pmt_box.snr_low
     - S/N lanes of widths 1 to 8 (g_width[0] to g_width[3])
     - 31,719
     - 2,160
     - 545 ps
     - as pmt_box.core
   * - pmt_box.snr_high
     - S/N lanes of widths 16 to 64 (g_width[4] to g_width[6])
     - 27,215
     - 1,725
     - 413 ps
     - as pmt_box.core
   * - pmt_sb1.core
     - pmt_sb1 without u_lanes
     - 27,557
     - 4,032
     - 445 ps
     - registered on one side: the sweep towards the lanes and the tile response beat are flops of this
       partition, and the writer entries, error pulses and scrub reports are flops of pmt_sb1.lanes
   * - pmt_sb1.lanes
     - u_lanes without its 32 tile buffer copies
     - 26,542
     - 3,389
     - 506 ps
     - registered on one side: the tile read controls, the encoded write bus and the scrub and fix
       enables are flops of this partition, and each tile copy returns its decoded word from flops
   * - pmt_sb1.tiles
     - the 32 tile buffer copies of u_lanes (pmt_sb1_tile)
     - 32,019
     - 1,280
     - 902 ps
     - as pmt_sb1.lanes
   * - pmt_mem.core
     - pmt_mem without the two ring writers
     - 38,390
     - 6,922
     - -381 ps
     - not registered on either side: the burst request and grant, the write data handshake, the write
       responses, the readable, marker and subband token handshakes and the event queue handshakes
   * - pmt_mem.writers
     - u_input_writer and u_series_writer
     - 29,585
     - 5,713
     - -359 ps
     - as pmt_mem.core

The cuts of pmt_box and pmt_sb1 meet the rule, and each of their partitions keeps the 375 ps of slack
required. The cut of pmt_mem leaves the signals listed above combinational in both partitions, so those
partitions miss the boundary budget, and the signals must be registered in the RTL before they are laid out.
Each partition is laid out on its own, and joining the partitions of a unit in one floorplan is not done.

4. Netlist runs
===============

The netlist of each unit is run twice, so that what is taped out is simulated as well as the RTL. The
targets read the final netlist of ``make pnr`` where the unit is laid out and the buffered netlist of ``make
synth-unit`` otherwise (NETLIST_FROM picks one), and fail when it is missing.

.. list-table:: Netlist targets
   :header-rows: 1

   * - Target
     - Simulator and cell models
     - Pass rule
   * - ``make netlist-reset``
     - Icarus Verilog with the platform's ASAP7 RVT cell models, every flop starting at X
     - every control output of the unit known from the first cycle after reset for 512 cycles, with every
       input idle
   * - ``make netlist-test``
     - Verilator, the netlist in place of the unit's RTL inside pmt_top, cell models written by Yosys from
       the Liberty cell functions
     - top_pulses passes against the model

Both targets first read the netlist into Yosys with the cell Liberty and fail on a net that a cell reads
and nothing drives (``check -assert``), because a gate-level run shows such a net only where its own
stimulus reaches it. NETLIST_UNITS picks the units. Verilator does not run the user primitives of the
platform's cell models, which is why the second run takes its cell models from the Liberty functions. The
unit's bound checker looks at internal signals and is left out of that build, while the checkers of the
other units and of the top-level ports stay in. The testbench is built with PMT_TB_NETLIST, which leaves out
its RAM error injection and every other path into a unit. The reset run needs a testbench per unit (dv/netlist/tb_UNIT_reset.sv) that lists
its control outputs, and the top-level run a wrapper (dv/netlist/UNIT_netlist.sv) that gives the netlist the
unit's interface ports.
