# Piemontite-FRB

Piemontite-FRB is a real-time single-pulse and fast-radio-burst search engine, written as hand-written
SystemVerilog for an ASIC. It takes 32 beams of 1,024-channel 8-bit Stokes-I spectra from one 25GbE MAC stream,
normalizes them, dedisperses every beam over 1,024 trials in two stages with its rings in LPDDR5, runs seven
boxcars, clusters threshold crossings into candidate records, vetoes events seen in too many beams, writes the
records into a host ring and sends trigger messages to the beamformer. The reference flow is ASAP7 at 400 MHz
(core) and 390.625 MHz (MAC stream).

```
 mac_clk | clk (400 MHz)
         |
 MAC AXIS 64 --> pmt_ing --> pmt_rob --> pmt_nrm --> pmt_mem <==> DRAM AXI4 256
         |                                          ^     ^
         |                               pmt_sb1 <--+     +--> pmt_sb2 --> pmt_box --> pmt_cnd --> pmt_coi --> pmt_dma --> host AXI4 128
         |                                                                                            |
         |                                                                                            +--> trigger AXIS 64
         |  pmt_csr: AXI4-Lite registers, counters, error log, interrupts, scrubber, table loading (to every unit)
```

## Features

Every unit below is built and runs at the top level.

| Unit | What it does |
|---|---|
| pmt_ing | Asynchronous FIFO from the MAC clock with a cross-domain reset handshake, a parser at one 64-bit word per cycle (Ethernet, 802.1Q with port VLAN ID, VID 0 priority-tagged, VID 4095 reserved, IPv4 with header checksum, UDP, beamformer header, FCS error from TUSER), fail-closed admission against a 16-entry binding table, source-move logging, a counter per drop reason |
| pmt_rob | Reorder window of 16 spectra per beam over a shared pool of 17 buffers per beam with a free list, duplicate, late, ahead and out-of-window drops, slides with flagged gaps, lost-beam timeout on the core clock with one declaration per loss, resync at a block boundary, a quorum time base computed as a pipelined tree, re-establishment after an outage or restart, overrun drops with the slot still leaving, lost and ahead status per beam, quarantine of a buffer whose free-list or queue entry has a double-bit error, a pool rebuild that returns quarantined buffers once no buffer is held, and a reset of the per-beam queue counts whenever the data queue is empty |
| pmt_nrm | Per-beam, per-channel running mean and variance in ECC RAM, normalization to signed 8 bits (noise at 16 codes, -128 flagged), channel mask, clipping, zero-DM subtraction with a reciprocal table (build option), two channels per cycle |
| pmt_mem | Input and subband rings in DRAM, 256-bit AXI4 manager with one ID per client and 32 reads outstanding (16 for stage 2), bursts split at the ring wrap and 4 KB, ring guards at the maximum delay, first valid block per epoch, bad-slot map, SLVERR/DECERR and timeout handling with ID quarantine and a fatal second timeout |
| pmt_sb1 | Table-driven FDMT per subband on 16 lanes, double-buffered tiles of four subbands, plan table in two banks with a cost check on load, each table word in two SECDED copies repaired from the good one, overrun detection |
| pmt_sb2 | Fine-trial summation on 32 lanes, window cache of three groups with continuous read issue, delay table in two banks with two SECDED copies per word, invalid propagation per trial group |
| pmt_box | Boxcars of 1 to 64 samples from running sums over a 64-sample history per trial, per-trial baseline and variance without division, held for up to hold_limit blocks in a trial with an event, S/N as signed 16 bits through a table-and-Newton inverse square root, minimum valid fraction, one result per cycle |
| pmt_cnd | Threshold and per-beam clustering over time, trial and width with 16 open clusters saved and restored per beam, closing one block after the peak's block, records in peak-time order, trigger offers at close |
| pmt_coi | Event map of 4 blocks x 8 time bins x 64 trial bins in SECDED RAM, decision per beam-block once every beam that is not lost or ahead has finished the block (or at the deadline, late, or forced when its queues fill), beam-block queue in SECDED RAM with its record counts in flops, veto above OUT_VETO_BEAMS beams in the peak cell, continuations never trigger, four-beat trigger messages with a per-beam holdoff and a four-message queue that drops and counts while TREADY is low, double-bit errors marked COUNT_UNKNOWN with the trigger suppressed (build option) |
| pmt_dma | Record FIFO, 128-bit AXI4 writes into the host ring, per-beam drop counts carried in the beam's next record, interrupt coalescing; it never stalls the search |
| pmt_csr | AXI4-Lite registers, two configuration banks with a commit at a block boundary, table-loading windows with bank locking, the old search-settings bank locked (STATUS.BANK_BUSY) until every beam has retired a beam-block of the committed bank, STATUS.READY after the RAM clears that follow a core reset, counters per unit and beam, error log, interrupts, scrubbing on from reset |

Every RAM wrapper instance is protected by SECDED with a scrub port, and every unit clears its working RAMs after
a core reset. The flop arrays that are still larger than 4,096 bits are listed under known issues. The
coincidence veto with its trigger port, and the zero-DM filter, are build parameters of pmt_top
(ENABLE_COINCIDENCE, ENABLE_ZERO_DM). Both options are linted and run end to end (top_no_coincidence,
top_no_zero_dm).

## Layout

| Folder | Contents |
|---|---|
| rtl/pkg, rtl/if | Package of sizes and formats, interfaces with modports between units |
| rtl/common | RAM, mirrored RAM, SECDED, ECC RAM, synchronizer, FIFO, arbiter and inverse square root wrappers |
| rtl/<unit> | Unit RTL and its file list |
| rtl/checkers | Bound SVA checker modules |
| rtl/top | pmt_top with flat ports |
| rtl/pmt_full.f, pmt_reduced.f, pmt_throughput.f | File lists per size |
| dv/unit | Unit testbenches, one folder per unit |
| dv/tb | Class-based top-level testbench |
| dv/model | Transaction-level reference model, frame writer (scapy), pulse injector and brute-force search (NumPy) |
| dv/gen | Generators of the constant tables and of the delay tables that software loads |
| dv/mutants | Mutant table (deliberate one-line RTL faults), its draw script and runner |
| dv/murphi | Murphi models of the reorder protocol and pipeline |
| doc | Interface and datapath specifications, design review |
| include/pmt_regs.h | Register header for software |

## Build and test

The machines of this project carry Verilator 5.052, slang, Verible, Yosys with read_slang, OpenSTA and
Python 3.11 with NumPy. The tests write their frames with scapy 2.8.0 (`pip install scapy==2.8.0`).

```
make lint test elab mutants  # the CI command (.ci/run); all targets share one pool of JOBS jobs
make test-<name>             # one test; results in build/test/<name>/
make mutants                 # the mutant table against its tests, each on a copy of the tree
make model                   # Murphi models (installs rumur), outside CI
make synth                   # Yosys, OpenROAD buffering and OpenSTA at full and reduced size, outside CI
make pnr                     # OpenROAD flow on ASAP7 at the reduced size, outside CI
make sensitivity robustness  # search targets on the reference model, outside CI
make latency                 # trigger latency on pmt_top at the throughput size, outside CI
make test-top_full_load robustness-rtl  # long runs of pmt_top, outside CI
```

`make lint` runs Verilator -Wall and slang on the default build and on each build option (no coincidence, no
zero-DM), and checks that every RTL and testbench file is as verible-verilog-format leaves it with default flags
(the package keeps its aligned columns). `make test` runs every unit and top-level test at the sizes they name,
from random initial state with assertions on, and prints `N passed, N failed`. `make elab` reads the full-size
design into Yosys and fails on a latch, a combinational loop, an undriven or a multiply driven net.
`make mutants` plants each row of dv/mutants/mutants.tsv in its own copy of the tree and runs the test that the
row names. A kill is a failure that the test reports itself (a compare, an assertion or its cycle watchdog). A
build error, a wall-clock time-out or a crash is no kill. The target fails on every row that is neither killed
nor waived with a written reason, except rows listed as known issues.

`make test` and `make mutants` run in one job graph. The longest builds start first (pmt_top, the throughput
testbench, stage 1, registers, memory), and a mutant starts once its test has been built from the unchanged
tree. ccache, which .ci/run installs, serves the Verilator runtime objects. The register and memory
testbenches are compiled at -O0 (NAME_OPT in their tests.mk).

`make synth` maps every unit onto the ASAP7 RVT cells, buffers the mapped netlist with OpenROAD
(`repair_design` before placement, fanout 20), as the layout flow does, and times it with OpenSTA at the slow
corner without wires. Because wires are left out, every path must keep 15 % of its period as slack (375 ps at
400 MHz, 384 ps at 390.625 MHz). A missing report section, a failed parse, a crash or a time-out fails the
target. `make sensitivity` places its 200 pulses 3,072 samples apart (SENSITIVITY_GUARD), because at the
earlier spacing of 448 to 511 one pulse's tail in the running channel mean and trial variance reached the
next pulse.

## Measured results

The figures below were measured on the design in this repository. Each names the command that measured it.
The search targets were measured on the reference model, which is bit-exact to the specification; the top-level
tests hold the RTL to that model, record for record, at the reduced size.

| Target (requirements) | Required | Measured | Command |
|---|---|---|---|
| Stage 2 busy at full load, LPDDR5 model 200 ns with random stalls | under 70 % | 65.7 % (token to last fine sample, 4 beam-blocks at the throughput size, warm DRAM start), no spectrum dropped, pool peak 3 of 68 | `make test-perf_throughput` |
| Stage 1 time per beam-block at the widest band (885-1,500 MHz) | within the block period | 39,494 cycles mean of 52,428.8 (75 %), longest 40,488, no overrun | `make test-perf_throughput` |
| Sensitivity: pulses reaching 90 % of the brute-force S/N | at least 90 % of 200 | 91.0 % at the full per-beam size with the statistics hold (hold_limit 2), pulses 448 to 511 samples apart (83.0 % before the hold); misses printed with their causes. The default spacing of 3,072 samples gave 93.3 % of the 150 pulses of 6 of its 8 jobs before the run was stopped | `make sensitivity SENSITIVITY_GUARD=448` |
| Robustness: extra candidates above 7 sigma, 1 % loss plus bursts up to 64 | at most 2 over 20 seeds | 0, untouched beams identical in every field but the coincidence count and the vetoed, triggered and unknown-count flags (reduced size, 40 blocks per seed, records from 5 sigma, default build) | `make robustness` |
| Robustness seeds 1 and 2 through the RTL | record for record against the model | both match at the full-load pace: 5 and 6 records, 84 and 81 counters equal | `make robustness-rtl` |
| Latency of the trigger | within 20 ms | 11.36 ms at the worst position: fill 8.43 ms (simulated input scaled to the full chip's per-beam rate), processing 0.44 ms (simulated at the throughput size and full-load pace), 2.49 ms computed for the beam-blocks of the other 28 beams at the measured stage-2 spacing of 35,533 cycles (cold start) | `make latency` |
| Delay tables against the cold-plasma law | (no target) | mean error 0.240 samples, 76.0 % of channels exact, worst 1 sample at full size; 0.272 samples, 72.8 %, worst 2 at the reduced size | `make test-tables_selftest` |
| Mutants (one-line RTL faults, half in control logic) | all killed, at most two waived | 33 rows: 31 killed, 2 waived with written reasons (M15, M35), none open | `make mutants` |
| CI time (make lint test elab mutants) | about ten minutes | 1,520 s (25.3 minutes) on 8 cores from a clean clone with an empty HOME, before top_ecc_reorder was listed as a known issue: 131 tests passed, top_ecc_reorder and the known issue top_overrun failed, 33 mutants run (31 killed, 2 waived); not measured on 2 cores | `.ci/run` |
| On-chip memory at full size, with check bits | about 75 Mbit (plan) | 75.77 Mbit in RAM wrappers (boxcar history 60.82, reorder pool 5.01) | `make synth` |
| Static timing at full size, slow corner, 15 % margin | every path meets 400 MHz | every unit meets: worst slack 416 ps (pmt_rob) against the 375 ps required, top-level ports 806 ps, after buffering to a fanout of 20 (144,547 buffers); 1.32 M cells and 141,845 flops outside the RAM macros; 16.9 minutes and 6.2 GB for buffering and timing. At the reduced size every unit meets too (worst 457 ps, pmt_rob) | `make synth` |
| Layout at the reduced size | routed, no DRC, timing met | not reached: the reduced top maps to about 890,000 cells outside the RAM macros, far past one layout run | `make pnr` |

The end-to-end tests (`make test`, tests named top_*) replay frames written by scapy through pmt_top at the
reduced size, with the LPDDR5 model, random host backpressure, random trigger backpressure and random register
timing, and compare every record in the host ring, every trigger message and every counter with the model:
dispersed pulses with widths 1 to 64, packet loss, bursts, a loss burst across a block boundary and across the
sequence wrap, reordering and duplicates, a jump of the stream, a beam running ahead, an outage with a dead beam,
a lost beam, frame faults, a spectrum with every channel masked, zero-DM and both build options, the coincidence
veto, trigger holdoff, trigger queue overflow and the decision deadline, DRAM SLVERR and DECERR on reads and
writes, read timeouts on the window ID and write timeouts on the input and series IDs with quarantine and
recovery, the fatal second timeout on the tile, window and series IDs, double-bit errors in one and both copies
of a plan and a delay-table word, in a live tile-buffer and window-cache word (also during a candidate storm
that fills the host ring), in one word of the normalization statistics, boxcar history and boxcar statistics
of single beams, in every word of those RAMs, in one word of the reorder pool, free list and queue, the cluster
table and a counter RAM, and in a beam-block queue descriptor of pmt_coi, single-bit errors corrected by the
scrubber, a host ring that overflows, a threshold change and a band
change committed in mid-run, and a reset of each clock domain alone in mid-traffic with a transfer in the first
cycle after it (for the core, with a trigger message half sent).

## Known issues

Each line gives the issue and its reason.

- Static timing is an estimate before placement. `make synth` times the buffered netlist without wires and
  leaves out paths from the reset ports, which are buffered only in placement. The full-size figure was measured with `make synth-full` on the RTL of this
  repository before the register-map constants of hold_limit were added (constants only, no logic), and the
  reduced-size figure on an earlier state of the RTL that did not yet hold the error-path changes of pmt_rob,
  pmt_nrm and pmt_box.
- `make pnr` does not complete. The reduced top is about 890,000 cells, far past one layout run, so the units
  must be laid out one by one after they are made smaller. At the reduced size pmt_sb1 is about 236,000 cells
  (32 tile ECC wrappers of about 4,600 cells each, mostly SECDED on words of 266 bits), pmt_sb2 about 133,000
  (13,312 accumulator flops), pmt_box about 123,000 (seven S/N lanes with their inverse square roots, about
  73,000, two 64-sample copies of the trial history and a 24-deep output queue) and pmt_mem about 100,000 (flop
  FIFOs of the two read ports and the series writer). RAM wrappers for those FIFOs and queues, shared SECDED
  encoders and an S/N computed only for the chosen width would bring them down. The gate-level run from X was
  not done.
- The sensitivity figure rests on the reference model. The statistics hold is built in pmt_box and top_pulses
  holds the RTL to the model with hold_limit 2 at the reduced size, but `make test-top_full_load`, which injects
  pulses across the trials and widths at the full per-beam size and compares every record, has not completed: it
  needs about 15.3 M core cycles, about 2.2 hours at the 1,900 cycles per second measured on the shared machine.
  The full run of `make sensitivity` at its default spacing of 3,072 samples was stopped with 6 of its 8 jobs
  done (93.3 % of 150 pulses). The remaining misses are pulses of width 1 that lose up to 22 % in the
  dedispersion tree, because eight fine trials share one coarse series, and pulses whose brute-force S/N is
  below the candidate threshold.
- The statistics hold slows the baseline and variance of a trial with events in every block to one update in
  hold_limit + 1 blocks.
- A continuation never triggers, so a real pulse whose cluster opens as the continuation of a vetoed cluster, or
  whose head cluster stayed below trigger_threshold, gets no trigger message (top_pulses beam 0 at spectrum 275,
  top_loss beam 3). Design review row DR-28 is open.
- Flop arrays over 4,096 bits at full size: the zero-DM reciprocal table of pmt_nrm (a constant table of about
  2,300 cells), the beat queue of pmt_sb1 (4,880 flops), the accumulators of pmt_sb2 (13,312 flops) and the slot
  table of pmt_rob (7,680 bits). The specification gives the reason and cost of each.
- top_overrun fails. It was written for buffers quarantined until reset, and the reorder specification now
  returns them at a pool rebuild, which the model of this case does not follow: the design writes more spectra
  per beam than the model expects (253 against 237) and sends one more trigger. It is not settled which side
  follows the specification.
- top_ecc_reorder fails. After the pool rebuild, the queue count reset and the staged queue writes joined
  pmt_rob, the queue-entry fault of beam 2 counts one quarantine where the model counts two and no pool rebuild
  where the model counts one, and beam 2's records 1 and 2 differ in S/N, valid fraction and member count.
  Beams 0, 1 and 3 match. It is not settled which side follows the specification, so this may be corrupted data
  of the touched beam.
- Double-bit errors in the coincidence map and the record queue are not modelled or tested at the top level; a
  beam-block queue descriptor error is (top_coi_descriptor). A damaged beam-block with no records gets no log
  entry and is reported on the scrub port only. Counter words were tested only in the bank of pmt_sb2, and the
  counter restart after a read SLVERR is not tested at the top level.
- A double-bit error in both copies of a plan or delay-table word is read by every beam until the table is
  loaded again, so top_ecc_plan and top_ecc_delay show the loss of the tile or trial group but no containment
  between beams. An input-ring write timeout cuts spectra of every beam for the same reason. Untouched beams are
  compared with a fault-free run of the model, not of the RTL.
- The specification does not fix the beam field of pmt_sb1 and pmt_sb2 log codes 0x04 and 0x07, or how many 0x04
  entries one corrupted tile-buffer or window-cache word gives. The design logs the token's beam for 0x04, beam 0
  for 0x07, and one 0x04 entry per read, and the tests accept that.
- top_dram_timeout_series and top_dram_timeout_input place the late response between the first and the second
  timeout. W beats restart a write ID's timer, so the cases depend on the stream pace.
- Quarantined reorder buffers return at a pool rebuild, which needs a pause in the input long enough for pmt_nrm
  to read every spectrum. Under uninterrupted full-load input they stay out of use, and once quarantine leaves
  fewer than 15 buffers per beam, a spectrum lost on every beam makes every beam overrun repeatedly. The Murphi
  models leave out the pool rebuild and the queue count reset, and `make model` was not rerun.
- pmt_sb1, pmt_sb2 and pmt_coi report at most one ECC correction per cycle on their scrub port, so
  ECC_CORRECTED and ECC_UNCORRECTABLE undercount when several of their RAMs report in the same cycle (design
  review row DR-29).
- pmt_rob does not hold decision and return-error log entries back while an earlier dropped entry is uncounted,
  so LOG_DROPPED can undercount, and a decision entry that arrives while one is pending replaces it (found by
  reading, not tested).
- At 110 idle cycles between frames, robustness seed 2 overran the reorder pool on every beam (written 1,212
  against 1,218 in the model), which the model does not predict at that pace. The robustness cases run at the
  full-load pace of 360 idle cycles, where both seeds match.
- The trigger latency figure computes the queue of the other 28 beams from the stage spacing measured at the
  throughput size. The run starts cold, which makes that spacing about 10 % shorter than a warm start; 10 % more
  on the queue part gives about 11.6 ms in total (computed, not measured).
- Trigger message sequence numbers of different beams in the same block depend on the order in which the beams
  finish it, so the testbench checks them only for continuity there.
- A double-bit error in both copies of one reorder queue entry (outside the single-fault model) stops that beam
  until reset.
- STATUS.BANK_BUSY stays set after a commit until every beam has retired a beam-block of the new bank, so it does
  not clear while the stream is stopped.
- pmt_coi logs can be dropped when its four-entry log queue is full; its counters still count.
- Mutants M15 and M35 are waived in dv/mutants/mutants.tsv. Each changes the reset value of a register that is
  never read before it is first written. eqy, run on M15, proved 674 of 675 partitions; the rsp_last partition
  differs because eqy pairs registers by name and assumes no reset. M35 was not run through eqy.
- The detection specification says pmt_box holds its input while its four-entry log queue is full. The design
  holds the start of a trial when three entries are taken, so that both entries a trial can log fit. box_log_hold
  checks only that the unit goes on with two entries queued.
- s_axis_mac_tready falls 2 to 4 mac_clk cycles after reset_n falls, because the request crosses a synchronizer.
  Beats taken in those cycles are discarded and counted as one truncated frame.
- pmt_rob moves the time base only when the quorum of beams has reached a sequence, so after one beam jumps the
  time base lags until a quorum beam's next packet. max_jump is sampled at the header lookup, so a change during
  a packet applies from the next packet.
- CI runs past the requirements' aim of ten minutes: 25.3 minutes on 8 cores for lint, test, elab and mutants.
  The three pmt_top builds (about 850 CPU-s each) and their runs are the critical path. A machine with 2 cores
  will take several times as long.
- The coverage and formal targets of the requirements are not built yet.
- slang runs with its default and extra warning groups as errors; -Weverything still reports sign-compare,
  arithmetic-width and unused-variable warnings that are not waived.
- Files past the 600-line guide: pmt_mem.sv (about 740 lines), pmt_nrm.sv, pmt_cnd.sv, pmt_rob.sv and
  pmt_csr_regs.sv (660 to 690), and pmt_rob_window.sv (about 650 lines, about 500 of logic).
