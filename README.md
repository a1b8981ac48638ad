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
| pmt_ing | Asynchronous FIFO from the MAC clock with a reset handshake of two Gray phase counters, one bit changing per step in every crossing, that no reset of either side withdraws, a parser at one 64-bit word per cycle (Ethernet, 802.1Q with port VLAN ID, VID 0 priority-tagged, VID 4095 reserved, IPv4 with header checksum, UDP, beamformer header, FCS error from TUSER), fail-closed admission against a 16-entry binding table, source-move logging, a counter per drop reason |
| pmt_rob | Reorder window of 16 spectra per beam over a shared pool of 17 buffers per beam with a held bit per buffer and a two-stage find-first allocation, duplicate, late, ahead and out-of-window drops, slides with flagged gaps, lost-beam timeout on the core clock with one declaration per loss, resync at a block boundary, a time base that moves to the newest sequence within a window of each packet that the quorum of live beams has reached (a bit-serial selection, with the resynchronization counts in a pipelined tree), so that lost beams move neither the time base nor a resynchronization while a beam is live, except under the provisional time base after an outage of every beam, where lost beams that are not returning can outvote fewer than Q carrying beams and resynchronize the stream, an epoch start at every rejoin slot with two marks per beam, configuration banks that change only at a beam's block boundary with the epoch start of a NEW_EPOCH commit on every beam's first block of the new bank, re-establishment after an outage or restart, overrun drops with the slot still leaving, lost and ahead status per beam, a queue entry in two SECDED copies on register-file macros (the copy holds beam and buffer) so that a damaged entry releases its buffer and its slot leaves flagged, repair of an entry lost in both copies once the queue has drained past it, every unwritten log entry counted in LOG_DROPPED |
| pmt_nrm | Per-beam, per-channel running mean and variance in ECC RAM, normalization to signed 8 bits (noise at 16 codes, -128 flagged), channel mask, clipping, zero-DM subtraction with a reciprocal table (build option), two channels per cycle |
| pmt_mem | Input and subband rings in DRAM, 256-bit AXI4 manager with one ID per client and 32 reads outstanding (16 for stage 2), bursts split at the ring wrap and 4 KB, ring guards at the maximum delay, first valid block per epoch, bad-slot map, SLVERR/DECERR and timeout handling with ID quarantine and a fatal second timeout, read-port queues and series write data in SECDED register-file RAM behind FIFOs that keep the cycle behaviour of flops |
| pmt_sb1 | Table-driven FDMT per subband on 16 lanes, double-buffered tiles of four subbands in two copies per bank, each beat encoded once and each lane decoding only its 32-bit granule, one scrub walker for the 32 tile copies, the sixteen first work copies in one wide RAM, the beat queue in SECDED register-file RAM, plan table in two banks with a cost check on load, each table word in two SECDED copies repaired from the good one, overrun detection |
| pmt_sb2 | Fine-trial summation on 32 lanes with the accumulators in granule-coded RAMs sized to the subband count, window cache of three groups in four SECDED RAMs scrubbed through the lane decoders, with continuous read issue, delay table in two banks with two SECDED copies per word, invalid propagation per trial group |
| pmt_box | Boxcars of 1 to 64 samples from running sums over a 64-sample history per trial, per-trial baseline and variance without division, held for up to hold_limit blocks in a trial with an event, S/N as signed 16 bits through a table-and-Newton inverse square root, minimum valid fraction, one result per cycle, the trial copy of the history and the result queue in SECDED register files |
| pmt_cnd | Threshold and per-beam clustering over time, trial and width with 16 open clusters saved and restored per beam, closing one block after the peak's block, the joined cluster formed once through one read port shared by the save, ranking and release, records in peak-time order, trigger offers at close, a chain number on every record that links a continuation to its head |
| pmt_coi | Event map of 4 blocks x 8 time bins x 64 trial bins in SECDED RAM, decision per beam-block once every beam that is not lost or ahead has finished the block (or at the deadline, late, or forced when its queues fill), beam-block queue in SECDED RAM with its record counts in flops, veto above OUT_VETO_BEAMS beams in the peak cell, a chain table (64 entries per beam, SECDED RAM) that carries the outcome, peak S/N and end of a head along its continuations and suppresses a continuation only within the chain's span and below its head's S/N, records sent to pmt_dma on credit, or without it when the queues run short or a record has waited 1,024 cycles, four-beat trigger messages with a per-beam holdoff and a four-message queue that drops and counts while TREADY is low, double-bit errors marked COUNT_UNKNOWN with the trigger suppressed (build option) |
| pmt_dma | Record FIFO whose places pmt_coi holds as credits, 128-bit AXI4 writes into the host ring, per-beam drop counts carried in the beam's next record, interrupt coalescing; it never stalls the search |
| pmt_csr | AXI4-Lite registers, two configuration banks with a commit at a block boundary, table-loading windows with bank locking, the old search-settings bank locked (STATUS.BANK_BUSY) until no slot or beam-block of the old bank is left in the pipeline, STATUS.READY after the RAM clears that follow a core reset, counters per unit and beam with every count port registered on entry, error log in SECDED RAM with every unit's log port registered on entry, ECC reports added up per cycle, interrupts, scrubbing on from reset |

Every RAM wrapper instance is protected by SECDED with a scrub port, and every unit clears its working RAMs after
a core reset. The flop arrays that are still larger than 4,096 bits are listed under known issues. The
coincidence veto with its trigger port, and the zero-DM filter, are build parameters of pmt_top
(ENABLE_COINCIDENCE, ENABLE_ZERO_DM). Both options are linted and run end to end (top_no_coincidence,
top_no_zero_dm).

## Layout

| Folder | Contents |
|---|---|
| rtl/pkg, rtl/if | Package of sizes and formats, interfaces with modports between units |
| rtl/common | RAM, mirrored RAM, SECDED, ECC RAM (whole-word and per-granule), ECC FIFO, synchronizer, FIFO, arbiter and inverse square root wrappers |
| rtl/<unit> | Unit RTL and its file list |
| rtl/checkers | Bound SVA checker modules |
| rtl/top | pmt_top with flat ports |
| rtl/pmt_full.f, pmt_reduced.f, pmt_throughput.f | File lists per size |
| dv/unit | Unit testbenches, one folder per unit |
| dv/tb | Class-based top-level testbench with its covergroups |
| dv/model | Transaction-level reference model, frame writer (scapy), pulse injector and brute-force search (NumPy) |
| dv/gen | Generators of the constant tables and of the delay tables that software loads |
| dv/mutants | Mutant table (deliberate one-line RTL faults), its draw script and runner |
| dv/murphi | Murphi models of the reorder protocol and pipeline |
| dv/coverage | Coverage report per unit and its exclusions, each with a reason |
| dv/netlist | Netlist runs of every unit: reset from X in Icarus, top_pulses with the unit's netlist |
| doc | Interface and datapath specifications, synthesis and layout flow, design review |
| syn | Synthesis per unit and of pmt_top, unit SDC with the boundary budget, layout configuration and report check |
| include/pmt_regs.h | Register header for software |

## Build and test

The machines of this project carry Verilator 5.052, slang, Verible, Yosys with read_slang, SymbiYosys,
OpenROAD with OpenSTA, Icarus Verilog 13 and Python 3.11 with NumPy. The tests write their frames with scapy 2.8.0
(`pip install scapy==2.8.0`).

```
make lint coverage elab mutants formal  # the CI command (.ci/run); all targets share one pool of JOBS jobs
make test                    # the test list without coverage
make test-<name>             # one test; results in build/test/<name>/
make coverage                # the test list, instrumented, with the coverage table per unit
make formal                  # SymbiYosys proofs of dv/formal
make mutants                 # the mutant table against its tests, each on a copy of the tree
make model                   # Murphi models (installs rumur), outside CI
make synth-unit UNIT=pmt_box # one unit at the reduced size against the boundary budget, outside CI
make synth-unit UNIT=pmt_box.core  # one layout partition of syn/partitions.tsv, outside CI
make synth                   # every unit, then pmt_top at reduced and full size, outside CI
make pnr                     # OpenROAD flow on ASAP7, block by block at the reduced size, outside CI (PNR_UNITS, PNR_JOBS)
make netlist-reset netlist-test NETLIST_UNITS=pmt_dma  # unit netlist from X, and in top_pulses, outside CI
make sensitivity robustness  # search targets on the reference model, outside CI
make latency                 # trigger latency on pmt_top at the throughput size, outside CI
make test-top_full_load robustness-rtl  # long runs of pmt_top, outside CI
```

`make lint` runs Verilator -Wall and slang on the default build and on each build option (no coincidence, no
zero-DM), and checks that every RTL and testbench file is as verible-verilog-format leaves it with default flags
(the package keeps its aligned columns). Every pin left open carries its reason and a local waiver where it is
left open. `make coverage` runs every unit and top-level test once, built with Verilator line and covergroup
coverage, from random initial state with assertions on, and prints `N passed, N failed`. Testbench and checker
files get no line points (dv/coverage/coverage_scope.vlt), because they are not design logic. It then merges the
coverage of the passing tests and prints lines and branches per unit and every cover point of the top-level
testbench. It fails on a unit under 90 % of its lines or branches, on a cover point not hit, on a missing or
unparsed coverage file and on an exclusion that matches nothing; every exclusion is in
dv/coverage/exclusions.tsv with its reason. Verilator counts if/else and ?: arms as branch points and case arms
as line points. `make test` runs the same list without instrumentation. `make elab` reads the full-size design
into Yosys and fails on a latch, a combinational loop, an undriven or a multiply driven net. `make formal` runs
each proof of dv/formal/proofs.mk and fails on a proof that fails, errors, times out or is undecided, except
proofs listed as known issues. `make mutants` plants each row of dv/mutants/mutants.tsv in its own copy of the
tree and runs the test that the row names, uninstrumented. A kill is a failure that the test reports itself (a
compare, an assertion or its cycle watchdog). A build error, a wall-clock time-out or a crash is no kill. The
target fails on every row that is neither killed nor waived with a written reason, except rows listed as known
issues.

The tests, the mutants and the proofs run in one job graph. The longest proofs and builds start first
(pmt_top, the throughput testbench, stage 1, registers, memory). Unit testbenches compile at -O0, except those
of pmt_sb1 and of the chain of pmt_cnd and pmt_coi, whose runs need -O1. Every testbench compiles with
Verilator's precompiled header. Mutants build at -O0 without coverage. ccache, which .ci/run installs, serves
the Verilator runtime objects, and the unchanged files of a mutant whose headers match an earlier build. Most
top-level cases run the MAC clock on the core clock's edges (+mac_at_core_rate, with the frames paced to
match), which saves about a fifth of their CPU; top_pulses and the reset cases keep the real 390.625 MHz.

`make synth-unit` synthesizes one unit as its own top onto the ASAP7 RVT cells, maps RAM wrappers of 4,096 bits
or less to flops as the layout flow does (unless the instance places its array on register-file macros), buffers the netlist with OpenROAD (`repair_design` before placement,
fanout 20) and times it with OpenSTA at the slow corner without wires, against the unit boundary budget of
syn/unit.sdc (Synthesis and Layout Flow, section 1). Because wires are left out, every path must keep 15 % of
its period as slack (375 ps at 400 MHz). It prints the cells outside the RAM macros against the layout budget
of 50,000, flops, memory bits, worst slack and the unit's port bits that are not registered. `make synth` runs
every unit and then pmt_top at both sizes, and lists every unit-to-unit signal that is combinational in both
units. `make pnr` runs the stock OpenROAD flow from one config.mk and the same SDC on the eight units within the
budget whole and on the layout partitions of pmt_mem, pmt_sb1 and pmt_box, one run at a time unless PNR_JOBS
is raised, and syn/pnr_check.sh reads each run's reports and fails on a missing section, a failed rule or a
run that did not finish. `make
netlist-reset` starts a unit's netlist from X in every flop in Icarus and requires every control output to
be known after reset, and `make netlist-test` runs top_pulses with that netlist in place of the unit's RTL
(Synthesis and Layout Flow, section 4). Both first fail on any net that a cell reads and nothing drives. They read the final netlist of make pnr where the unit is laid out and
the buffered netlist of make synth-unit otherwise (NETLIST_FROM). syn/partitions.tsv cuts pmt_box, pmt_sb1 and
pmt_mem into layout partitions at submodule boundaries, which synth-unit and pnr take by name (pmt_box.core).
`make sensitivity` places its 200 pulses 3,072 samples apart (SENSITIVITY_GUARD), because at the earlier
spacing of 448 to 511 one pulse's tail in the running channel mean and trial variance reached the next pulse.

## Measured results

The figures below were measured on the design in this repository, at the commit named where it is not the
final one. Each names the command that measured it.

| Target (requirements) | Required | Measured | Command |
|---|---|---|---|
| Throughput at full load through pmt_top: LPDDR5 model with 200 ns latency and random stalls, random host backpressure, no testbench write into design state | no spectrum dropped, stage 2 under 70 % busy | PASS at commit bf99a17 (before the registered partition cuts of pmt_sb1 and the input stage of pmt_mem, and not run since): stage 2 busy 64.2 % (817,584 of 1,273,822 cycles of the MEASURE registers), 0 spectra dropped (OVERRUN), 82 of 82 records and 15 of 15 trigger messages matched to the model, 96 counters equal; 1,474,560 MAC beats. At commit 5e0d26e the run took 41.3 minutes of simulation (2,477 s of CPU); its time at bf99a17, beside a layout, was not recorded | `make test-top_full_load` |
| Stage 2 busy at full load, throughput testbench | under 70 % | 66.2 % at commit 5e0d26e, in the CI run of that commit (138,730 busy cycles, token to last fine sample, over 4 stage-2 beam-blocks of 52,428.8 cycles at the throughput size), no spectrum dropped, pool peak 3 of 68. The run starts warm: the testbench moves the first valid block inside pmt_mem back, so that every tile and window read goes to DRAM from the first block. The data read is power-up content and all 512 trial groups come out invalid, so the run measures timing only. 16 s of simulation after a 1-minute build | `make test-perf_throughput` |
| Stage 1 time per beam-block at the widest band (885-1,500 MHz) | within the block period | 39,458 cycles mean of 52,428.8 (75 %), longest 40,469, no overrun, at commit 5e0d26e (same run as the row above) | `make test-perf_throughput` |
| Sensitivity: pulses reaching 90 % of the brute-force S/N | at least 90 % of 200 | 92.5 % (185 of 200) at commit 5e0d26e (also at 1470376), on the reference model at the full per-beam size (1,024 channels, 1,024 trials, 1,200-1,500 MHz), pulses 3,072 samples apart, hold_limit 2. The 15 that miss are 13 width-1 and 2 width-2 pulses. 12 of them fall below 0.9 from the dedispersion tree alone (median tree loss 8.1 % at width 1), and 3 with a brute-force S/N of 7.03 or less leave no record. 26 minutes with JOBS=8 | `make sensitivity` |
| Robustness: extra candidates above 7 sigma, 1 % loss plus bursts up to 64 | at most 2 over 20 seeds | 0 over 20 seeds at commit 5e0d26e (the final reference model), and the untouched beams of every seed identical in every field but the coincidence count and the vetoed, triggered and unknown-count flags (reference model, reduced size, 40 blocks per seed, records from 5 sigma). 1.1 minutes with JOBS=6 | `make robustness` |
| Robustness seeds 1 and 2 through the RTL | record for record against the model | both matched at commit f7a2ab2 (before the registered partition cuts of pmt_sb1 and the input stage of pmt_mem, and not run since) at the full-load pace (360 idle cycles after each frame): 5 of 5 and 6 of 6 records, 100 and 97 counters equal, no trigger message expected. Only the lossy run of each seed goes through the RTL (reduced size, 40 blocks) | `make robustness-rtl` |
| Latency of the trigger | within 20 ms | 11.36 ms at the worst position at commit f7a2ab2 (before the registered partition cuts of pmt_sb1 and the input stage of pmt_mem, and not measured since; also 11.36 ms at 5e0d26e): fill 8.43 ms (421,690 simulated cycles scaled by 8 to the full chip's per-beam input rate), processing 0.44 ms (simulated at the throughput size and full-load pace, 140 cycles fewer than at commit 6d94e11), 2.48 ms computed for the beam-blocks of the other 28 beams at the measured stage-2 spacing of 35,485 cycles (cold start) | `make latency` |
| Delay tables against the cold-plasma law | (no target) | mean error 0.240 samples, 76.0 % of channels exact, worst 1 sample at full size; 0.272 samples, 72.8 %, worst 2 at the reduced size | `make test-tables_selftest` |
| Coverage of lines and branches per unit, cover points | 90 % in every unit, every cover point | every unit over 90 % at commit a1542b1: lines 99.1 % and branches 98.3 % over the design, lowest pmt_dma with 94.8 % of lines and 93.4 % of branches, pmt_rob 99.3 % and 98.5 %; 128 of 135 cover points hit, the other 7 excluded with their reasons; the two build-option tests and perf_throughput, sb2_throughput and box_full are built without coverage, each with its reason in the exclusions, and testbench and checker files carry no line points | `make coverage` |
| Formal proofs | proved at small sizes | 10 proofs, all passed and all unbounded (induction) at commit a1542b1: SECDED at 13, 32 and 64 data bits with zero, one and two flipped bits, the FIFO at depths 2 and 3, the round-robin arbiter, pmt_dma's record input never stalled and its record credits held to the FIFO's room (credits_match_room, credited_record_taken), the outstanding-read limit of a read port (with its burst count stated as the port's own, design review DR-49), reorder buffer ownership, and the asynchronous FIFO with both clocks and both resets free at every step and a free delay on each synchronizer bit (no entry read that was not written since the last reset of both sides, order kept, nothing read twice). Nine run abc pdr. The asynchronous FIFO proof, in which each clock is the enable of its flops on the solver clock, runs pdr on its five properties joined into one output and passed at commit 0e97745 in 0.9 CPU-minutes (53 s, 50 to 73 s in four runs on a shared machine), against 13.7 CPU-minutes under SymbiYosys's multiclock option with scorr, dc2 and dretime ahead of pdr at commit 0e9fefb on the same machine. Both figures are from `make formal-async_fifo.unbounded` | `make formal` |
| Mutants (one-line RTL faults, half in control logic) | all killed, at most two waived | 51 rows at commit a1542b1: 49 killed, 2 waived with written reasons (M15, M35), none open. M37 to M46 were drawn with the same script on the units restructured since the first draw (seed 37). Rows whose lines moved were re-pointed. M47 to M54 were drawn with the same script on the lines changed since by the bank lock, the record credit, the stage count ports and the phase handshake (seed 47, draw.py --commits with the commits of those changes). Five fell on the phase handshake of pmt_async_fifo and three on pmt_sb_events, none on the bank lock or the record credit. All eight were killed at commit 6c2b12e, M49 by sb1_done_held, in 296 CPU-seconds from an empty compiler cache (`make mutant-M47` to `make mutant-M54`). M07 and M42 were re-pointed to the signals renamed by the registered unit boundaries | `make mutants` |
| CI time (.ci/run) | half an hour on eight cores, within 80 minutes on two | 72.6 minutes on two cores at commit d1ad162 (clean clone, empty HOME, taskset to cores 0 and 1, JOBS=2, 144.4 CPU-minutes). At commit a1542b1 (the final RTL and tests; later commits change documents only) a clean clone with an empty HOME passed in 69.3 minutes with JOBS=3 on eight cores shared with layouts and make synth: 205 passed, 0 failed (rob_probe_slip_past_jump_reduced failed as a listed known issue), coverage met (99.1 % of lines, 98.3 % of branches), 10 proofs passed, 49 mutants killed and 2 waived, 149.0 CPU-minutes (8,396 s user and 543 s system), 3 % more than at d1ad162. It was not timed on two cores again | `.ci/run` |
| Cells per unit at the reduced size, after buffering | at most 50,000 per unit | 8 of 11 units within, every unit meets its 375 ps of slack, at commit a1542b1. pmt_mem (68,172), pmt_sb1 (87,307) and pmt_box (95,153) are over, so make synth fails. They are laid out as layout partitions, those of pmt_box and pmt_sb1 within the budget and registered at their cuts, those of pmt_mem within the budget but not registered at their cut (tables below). No unit-to-unit signal is combinational on both sides | `make synth` |
| Static timing of pmt_top at the reduced size, slow corner, 15 % margin | every path meets 400 MHz | every unit meets inside pmt_top at commit a1542b1, worst u_rob 498 ps, then u_csr 535 ps and u_sb2 590 ps, 52,494 buffers. Buffering and timing took 10.7 minutes in 2.6 GB | `make synth` |
| Static timing at full size, slow corner, 15 % margin | every path meets 400 MHz | every unit meets at commit a1542b1, worst u_rob 414 ps (57 levels, flop to flop inside the reorder window), then u_csr 494 ps and u_sb2 567 ps, every other unit 591 ps or more. 1,010,374 cells and 117,057 flops before buffering, 110,554 buffers. Buffering and timing took 23.4 minutes in 4.6 GB, and the whole make synth took 70 minutes with JOBS=2 beside layouts and CI, at most 4.8 GB | `make synth` |
| On-chip memory at full size, with check bits | about 75 Mbit (plan) | 76.14 Mbit in RAM wrappers at commit a1542b1 (76,138,194 bits), 1.02 times the plan: pmt_box 62.17 (boxcar history 60.82), pmt_rob 5.06 (pool 5.01), pmt_sb1 4.04, pmt_nrm 2.02, pmt_sb2 1.48, pmt_coi 0.83, pmt_csr 0.44, pmt_cnd 0.10 and pmt_mem 0.01. They tile onto 11,257 fakeregfile macros of 3.08 mm2 in all | `make synth` |
| Layout, block by block at the reduced size | every block routed, no DRC, no negative setup or hold slack at WC and BC | make pnr does not pass. The blocks were run one by one with PNR_UNITS on the flow of this tree, in which unit-to-unit port delays refer to the clock at a register of the unit (Synthesis and Layout Flow, section 1), with MALLOC_ARENA_MAX=2 in the environment from the detailed routing of pmt_box.snr_high on. pmt_box.snr_high and pmt_box.snr_low pass (commit e225b5c, their final RTL): every net routed, 0 router DRC violations, worst setup slack 32.5 and 72.5 ps at WC, worst hold slack 46.6 and 46.8 ps at BC, 30,144 and 35,201 instances, 3,681 and 4,320 um2, 42 % utilization, 54.3 and 59.1 mW, 1.1 and 1.5 hours on four threads, at most 8.9 and 10.1 GB. pmt_sb2 (commit d36e88a, at 25 % utilization) met timing at the end of global routing (setup slack 214.9 ps at WC, hold slack 49.7 ps) but was ended by the kernel for memory in detailed routing twice: beside another routing run at 14.5 GB, and alone at 24.3 GB on four threads, 40 % into the first iteration with 3,373 violations. pmt_coi (commit 57656f9, its final RTL) routed every net with 0 router DRC violations but fails the power-grid check of the flow's final report, so the run writes no final figures. 98 filler and end-cap instances, in row pieces 4 um wide between two macros just below and above them, reach no power stripe, because the stripe of that channel spans only the height of the macros. With that check left out in a copy of the run, it meets setup by 190.8 ps at WC and hold by 33.9 ps at BC (53,664 instances, 14,687 um2, 44 % utilization, 83.5 mW). It took 2.1 hours, and detailed routing on four threads took 17.9 GB. pmt_csr (commit 57656f9) did not finish. At global routing, hold repair inserted 3,845 buffers in 78 minutes for 2,607 endpoints, most of them register outputs that must hold for 5 % of the period after the clock at the unit register, and the incremental global routing after it was stopped after 80 more minutes. pmt_box.core (commit e225b5c, at 25 % utilization) reached the end of global routing with 584.7 ps of negative setup slack at WC (TNS -19,056 ps) on the partial sums of the boxcar history, whose 136 macros spread over a die 415 um wide, and was not routed. pmt_sb1.tiles (commit d36e88a, at 22 %) reached global routing and was stopped there to leave memory for the routing of pmt_sb2. The macro placer found no packing for the 184 macros of pmt_sb1.lanes at 23 % either (commit d36e88a). pmt_sb1.core and pmt_nrm were not started. The partitions of pmt_mem were not laid out, because their cut is not registered. pmt_ing, pmt_dma, pmt_cnd and pmt_rob were not laid out again with this flow. With the port delays referred to the ideal clock edge they had passed: pmt_ing at commit bebee64 (18,024 cells), pmt_dma at bd8a034 (23,156 cells) and pmt_cnd at 1af7cba (41,362 cells) with a 2 um macro halo, and pmt_rob at its final RTL 1578860 (62,661 instances, worst setup slack 21.8 ps at WC, worst hold slack 43.7 ps at BC, 20.5 GB in detailed routing on six threads). Against the ideal edge, hold repair filled the registered unit-to-unit inputs of pmt_coi and pmt_csr with delay buffers until CTS stopped at its buffer limit | `make pnr` |
| Netlist runs of every unit | every control output known after reset from X; one top-level test passes | In the buffered netlists of make synth-unit for the RTL of commit 4d05634, every net that a cell reads has a driver in all eleven units, and reset from X (Icarus, ASAP7 cell models, 512 cycles) leaves every control output known in ten of them. pmt_ing fails as a known issue. Its s_axis_mac_tready is X in every cycle after reset, because the handshake phase flops of pmt_async_fifo (write_phase, read_phase) have no reset and keep their X. top_pulses passes against the model (11 of 11 records, 97 counters equal) with the netlist of each of the eleven units in place of its RTL inside pmt_top, each run 1 to 2.5 minutes after a build of 5 to 15 minutes. The netlist of pmt_box in that run was synthesized before wires joined inside a module were given buffers, with the same cells and no undriven net. After the later changes, the six units whose RTL changed since (pmt_csr, pmt_nrm, pmt_sb2, pmt_box, pmt_sb1 and pmt_mem) were synthesized again at commit 5e0d26e (the final RTL of the first four), and each passed the driver check, the reset run from X and top_pulses (11 of 11 records, 97 counters equal). pmt_sb1 at commit ef85135 and pmt_mem at commit a1542b1 (their final RTL) were synthesized again and passed the same three runs (pmt_mem with 11 of 11 records and 97 counters equal). The laid-out netlist of pmt_rob on its final RTL (the layout of the layout row, NETLIST_FROM=pnr) passed the same three runs (11 of 11 records, 97 counters equal), with the models of the RAM macros that a laid-out netlist instantiates. The other laid-out units were not run as laid-out netlists, and pmt_top was not run as a whole netlist | `make netlist-reset netlist-test` |

The cells of each unit at the reduced size, after buffering, are listed in the following table (`make
synth` at commit a1542b1, which runs `make synth-unit UNIT=<unit>` for every unit: RAM wrappers over 4,096
bits and arrays that their instance places on register-file macros are macros, the rest in cells, constants
on tie cells, 375 ps of slack required).

| Unit | Cells | Flops | Worst slack | Budget |
|---|---|---|---|---|
| pmt_ing | 18,687 | 3,298 | 763 ps | within |
| pmt_rob | 48,203 | 3,826 | 498 ps | within |
| pmt_nrm | 48,849 | 4,835 | 499 ps | within |
| pmt_mem | 68,172 | 12,635 | 516 ps | over |
| pmt_sb1 | 87,307 | 8,701 | 617 ps | over |
| pmt_sb2 | 49,807 | 3,031 | 519 ps | within |
| pmt_box | 95,153 | 8,744 | 592 ps | over |
| pmt_cnd | 44,630 | 5,517 | 623 ps | within |
| pmt_coi | 33,158 | 7,088 | 764 ps | within |
| pmt_dma | 24,117 | 5,464 | 452 ps | within |
| pmt_csr | 45,121 | 6,580 | 571 ps | within |

The three units over the budget are cut into layout partitions at submodule boundaries (syn/partitions.tsv,
Synthesis and Layout Flow, section 3). The partitions, measured the same way, are listed below. Those of
pmt_box and pmt_sb1 have every signal across a cut registered on one side. Those of pmt_mem fit the cell
budget, but signals cross their cut unregistered on both sides, so they miss the boundary budget.

| Partition | Contents | Cells | Flops | Worst slack | Commit |
|---|---|---|---|---|---|
| pmt_box.core | pmt_box without the S/N lanes | 35,205 | 4,702 | 592 ps | a566f96 |
| pmt_box.snr_low | S/N lanes 0 to 3 | 31,719 | 2,160 | 545 ps | 02ef86b |
| pmt_box.snr_high | S/N lanes 4 to 6 | 27,215 | 1,725 | 413 ps | 02ef86b |
| pmt_sb1.core | pmt_sb1 without its lanes | 27,557 | 4,032 | 445 ps | ef85135 |
| pmt_sb1.lanes | the lanes without their 32 tile copies | 26,542 | 3,389 | 506 ps | ef85135 |
| pmt_sb1.tiles | the 32 tile copies | 32,019 | 1,280 | 902 ps | ef85135 |
| pmt_mem.core | pmt_mem without its two writers | 38,390 | 6,922 | -381 ps | ee3df00 |
| pmt_mem.writers | the input and series writers | 29,585 | 5,713 | -359 ps | ee3df00 |

The end-to-end tests (tests named top_*) replay frames written by scapy through pmt_top at the reduced size,
with the LPDDR5 model, random host backpressure, random trigger backpressure and random register timing, and
compare every record in the host ring, every trigger message and every counter with the model: dispersed
pulses with widths 1 to 64, packet loss, bursts, a loss burst across a block boundary and across the sequence
wrap, a maximum-delay pulse whose sweep crosses the subband ring wrap, reordering and duplicates, a jump of the
stream, a beam running ahead, an outage with a dead beam, a lost beam, a lost beam coming back ahead of the only live beam, the quorum in force falling to the live beams, an outage of every beam with a slipped beam back after the others and back first, frame faults, a spectrum with every
channel masked, zero-DM and both build options, the coincidence veto, chains of continuations, trigger holdoff,
trigger queue overflow and the decision deadline, DRAM SLVERR and DECERR on reads and writes, read timeouts on
the window ID and write timeouts on the input and series IDs with quarantine and recovery, the fatal second
timeout on the tile, window and series IDs, double-bit errors in one and both copies of a plan and a
delay-table word, in a live tile-buffer and window-cache word (also during a candidate storm that fills the
host ring), in one word of the normalization statistics, boxcar history and boxcar statistics of single beams,
in every word of those RAMs, in one word of the reorder pool and queue, twelve queue faults under uninterrupted
full-load input, a queue entry lost in both copies, the cluster table and a counter RAM, the coincidence map,
the record queue, the chain table (also alone, with no map error in the same cycle) and a beam-block queue
descriptor of pmt_coi, a double-bit error in the spectrum buffer of pmt_nrm, single-bit errors corrected by the
scrubber, a pool overrun under an LPDDR5 stall, a stage-1 overrun from a tile read answered late, window reads
beyond the ring guard after the maximum delay is lowered, DRAM responses on IDs with nothing outstanding, host
writes answered with SLVERR and DECERR, a host ring that overflows, frames with a bad IPv4 header checksum, a
source MAC move of a bound beam, plan and delay-table loads that fail their seal so that the stream starts with
no valid table, an illegal ring geometry, a subband ring of more slots than SUBBAND_RING_BLOCKS kept through a
stream (every series write rejected), a commit pending across two jumps of the stream back below its block,
register writes outside the map, into the current bank and into a
busy table window, a commit while a commit is pending, a threshold change and a band change committed in
mid-run, a channel mask committed ahead of its block with the stream running and the commit state read until
it flips at the block's first spectrum, a commit followed by a stopped stream in which the old bank is released and loaded again, a NEW_EPOCH commit at a block that every beam has passed with a channel mask in the new bank, a quorum of 2, 3 and 4 with every other beam silent past its timeout, ID-0 timeouts that meet a spectrum the input writer has already decided, runs of invalid tile answers of several beams back to back, a block whose records exceed the host-ring FIFO while the host takes every write, a reset of
each clock domain alone in mid-traffic with a transfer in the first cycle after it (for the core, with a
trigger message half sent), MAC resets inside and just after the reset handshake of the one before, and a
core reset inside a MAC reset.

## Known issues

Each line gives the issue and its reason.

- pmt_mem (68,172 cells), pmt_sb1 (87,307) and pmt_box (95,153) are over the 50,000-cell budget of one unit,
  so `make synth` fails. In pmt_sb1 each of the 32 tile copies needs its own read multiplexer and decoder (about
  870 cells each), because the lanes make 32 one-byte tile reads in every cycle and a plan may use 90 % of the
  cycles, which leaves no time to share a decoder, and the rest of the unit is over 50,000 cells without them.
  In pmt_box the seven S/N lanes take 57,148 cells while bit-exact to the present detection arithmetic, and
  the budget needs an S/N computed once per sample for a width chosen by a cheaper score, which changes the
  specification, the model and the sensitivity figure. In pmt_mem the event queues take about 11,900 cells
  (eleven four-entry FIFOs), the series write-data queue about 7,900 and the tracking and token queues about
  10,800, which stay in flops on purpose, because a double-bit error there would release a wrong block to
  stage 2 that nothing downstream could catch. The input stage of the spectrum port added about 1,500 cells
  to pmt_mem, and its input writer's W stage (about 1,900 cells) could now be fed from that stage directly,
  which was not done. The three units are laid out as layout partitions instead. Those of pmt_box and
  pmt_sb1 meet the cell budget and have every signal across a cut registered on one side. The partitions of
  pmt_mem (core, writers) fit the cell budget, but the burst, write-data, response, token and event
  handshakes cross their cut unregistered on both sides, so they miss the boundary budget by 381 ps and
  were not laid out. A partition's netlist keeps its unit's module name.
- make pnr does not pass (layout row). Of the blocks laid out with the present flow, pmt_box.snr_high and
  pmt_box.snr_low pass. pmt_coi routes cleanly and meets timing but fails the power-grid check on row pieces
  between two macros, which the next floorplan must either power (a stripe over the whole channel) or leave
  without rows. pmt_csr did not finish global routing after its hold repair. The 5 % hold budget of every
  unit-to-unit output costs a delay buffer chain on each registered output bit, and pmt_csr drives several
  thousand configuration bits. pmt_box.core misses setup by 584.7 ps at global routing, because the low
  utilization that lets its 136 history macros be packed spreads them over the die. The macro placer found
  no packing for pmt_sb1.lanes at 23 % utilization. The detailed routing of pmt_sb2 ran out of the 24 GB machine on four threads. pmt_sb1.tiles, pmt_sb1.core, pmt_nrm and the partitions
  of pmt_mem were not laid out, and pmt_ing, pmt_dma, pmt_cnd and pmt_rob were laid out only with the earlier
  port delays. Detailed routing of a block of 35,000 to 55,000 instances takes 10 to 18 GB on four threads,
  so one routes at a time on a 24 GB machine, and a plain make pnr of all 16 blocks takes more than a day.
  Joining the laid-out units in one floorplan of pmt_top is not done, and neither is a netlist run of pmt_top
  as a whole.
- The two handshake phases and the write pointer of pmt_async_fifo have no direct reset, because a reset of one
  side alone must not put them out of step with the other side (Ingest, section 7). The testbench starts from
  every value of the handshake flops and meets the TREADY bound, but a gate-level run of pmt_ing started from X
  keeps the phases unknown, so s_axis_mac_tready stays X after reset (netlist_reset_pmt_ing, listed as a known
  issue of the netlist runs). Four designs that set the phases to a known value while both sides are in reset
  were tried, and each failed the async FIFO proof on read_written or read_in_order: with free clocks a side
  cannot tell a stale view of the other side's reset from a current one, so a forced phase can meet a running
  partner. The best of them passed the bounded proof to depth 30 and the unit test and failed the unbounded
  proof at step 39, and its netlist still left s_axis_mac_tready X. Silicon starts from 0 or 1 in every flop,
  and the testbench shows the bound from every such start.
- A double-bit error in the last granule of an entry of the pmt_sb1 beat queue, which holds the header fields,
  can send a beat with a wrong beam, block, subband or trial, or lose the done token of its block, so its
  damage is not held to its own beam-block. The specification states it.
- Double-bit errors in the trial copy and the result queue of pmt_box, and in the queues of pmt_mem, pmt_nrm
  and the pmt_sb1 work buffers and series queue, are tested in the unit testbenches only. pmt_box reports its
  two on the scrub port alone (ECC_UNCORRECTABLE and log code 0x04 of the register block), with no counter or
  log code of its own. Its copy streams assume that each trial arrives as samples 0 to 31 in order, which a
  checker asserts.
- A scrub step of the pmt_sb2 window cache reports at most one correction and one double-bit error per RAM
  word, so two single-bit errors in one word count once.
- Static timing is an estimate before placement. `make synth` times the buffered netlist without wires and
  leaves out paths from the reset ports, which are buffered only in placement (design review DR-47 shows what
  that hides).
- The sensitivity and robustness figures rest on the reference model, which is bit-exact to the
  specification. The 200-pulse set was not run through the RTL, and of the robustness runs only the lossy case
  of seeds 1 and 2 was.
- A transfer between units in the first cycle of a core reset is lost on both sides, and outputs that come
  straight from flops cleared by reset keep their value in that cycle (Interface Specification, section 2).
- In top_pulses the record of beam 0 at spectrum 275 (peak 288) gets no trigger message. Under the chain rule
  it is judged on its own and vetoed on its own count, because that case places pulses in all four beams in the
  same cells. The model and the design agree.
- A chain of continuations that lives for more than 64 records of its beam loses its chain-table entry, and its
  tail is then judged on its own (Coincidence specification section 3.5, design review row DR-39).
- A queue entry lost in both copies is repaired once the reorder queue has drained past it, not through the
  lost-beam timeout, because a beam that keeps receiving packets never times out. Only its slot is lost. The
  formal proof of buffer ownership assumes no entry lost in both copies; the bound assertions and the Murphi
  model cover the repair. make model found no error at commit f937103: the protocol model explored 3,624,384
  states (depth bound 12, one search thread) and the pipeline model 581,621.
- Formal proofs not written: every spectrum slot leaving pmt_rob exactly once, the ring guards of pmt_mem (a read
  never passes its writer nor falls more than the maximum delay behind it) and one AXI ID per client at the
  pmt_mem level. Their bound SVA checkers run in simulation. A buffer left free being offered within three
  cycles was not decided by the solvers and runs in simulation only.
- 7 cover points are excluded with their reasons in dv/coverage/exclusions.tsv: four need a faulty internal
  unit and are raised in unit cases (rob_free_error_reduced, mem_epoch, mem_errors, mem_dr11), two table-write
  rejects need a window write in the cycle in which the unit takes a token of the bank it writes, which the
  bank lock rules out (sb1_tables and sb2_tables raise them), and pmt_dma's count queues can never fill (design
  review DR-44).
- A frame whose words are all in the FIFO when mac_reset rises is parsed whole or cut, depending on whether the
  core side reads it before the handshake holds it (Ingest, section 7), so top_reset_mac_twice accepts either.
- pmt_rob's and pmt_coi's unwritten log entries are counted (LOG_DROPPED per reorder beam, LOG_OVERFLOW for
  pmt_coi), but no top-level case drops a reorder log entry, because the register block serves the reorder log
  port far faster than any stimulus fills it. rob_log_stall tests it in the unit testbench.
- The statistics hold slows the baseline and variance of a trial with events in every block to one update in
  hold_limit + 1 blocks.
- Flop arrays over 4,096 bits at full size: the zero-DM reciprocal table of pmt_nrm (a constant table of about
  2,300 cells) and the slot table of pmt_rob (7,680 bits). The specification gives the reason and cost of each.
- A double-bit error in both copies of a plan or delay-table word is read by every beam until the table is
  loaded again, so top_ecc_plan and top_ecc_delay show the loss of the tile or trial group but no containment
  between beams. An input-ring write timeout cuts spectra of every beam for the same reason. Untouched beams are
  compared with a fault-free run of the model, not of the RTL.
- top_dram_timeout_series and top_dram_timeout_input place the late response between the first and the second
  timeout. W beats restart a write ID's timer, so the cases depend on the stream pace.
- At 110 idle cycles between frames, robustness seed 2 overran the reorder pool on every beam (written 1,212
  against 1,218 in the model), which the model does not predict at that pace. The robustness cases run at the
  full-load pace of 360 idle cycles, where both seeds matched. This was seen before buffer ownership replaced
  the free list and was not run again.
- The trigger latency figure computes the queue of the other 28 beams from the stage spacing measured at the
  throughput size. The run starts cold, which makes that spacing about 10 % shorter than a warm start; 10 % more
  on the queue part gives about 11.6 ms in total (computed, not measured).
- Trigger message sequence numbers of different beams in the same block depend on the order in which the beams
  finish it, so the testbench checks them only for continuity there.
- When the stream stops in the middle of a beam-block that started under the old bank (COMMIT_BLOCK already
  passed at the commit), STATUS.BANK_BUSY stays set until that beam-block completes or the core is reset
  (Registers, section 4.2).
- Mutants M15 and M35 are waived in dv/mutants/mutants.tsv. Each changes the reset value of a register that is
  never read before it is first written. eqy, run on M15, proved 674 of 675 partitions; the rsp_last partition
  differs because eqy pairs registers by name and assumes no reset. M35 was not run through eqy. No rows were
  drawn on the reorder quorum and bank of pmt_rob, and no drawn row fell on the bank lock of pmt_csr_commit or
  the record credit between pmt_coi and pmt_dma.
- After a core reset s_axis_mac_tready is low within five mac_clk cycles, because the request crosses a
  synchronizer. Beats taken in those cycles are discarded and counted as one truncated frame.
- pmt_rob moves the time base only at a packet, and only to a sequence at most ROB_WINDOW behind it (Reorder,
  section 5). When the newest sequence that the quorum in force has reached lies further behind, the packet is
  AHEAD either way and the time base waits for a packet within a window of that sequence. max_jump is sampled
  at the header lookup, so a change during a packet applies from the next packet.
- Beams that run more than ROB_WINDOW ahead of the live beams, within max_jump, send only AHEAD packets, which
  do not count as accepted for the timeout, so they are declared lost, and then they move no time base and
  cannot rejoin until a resynchronization, even when they outnumber the live beams. In a run of the reference
  model with Q = 4, beams 0 to 2 running 20 spectra ahead of beam 3 lost 292 of 300 spectra each as AHEAD.
- After an outage of every beam, the provisional rules (Reorder, section 5) let C + 1 lost beams that agree
  outvote the C beams that carry the time base, so a tie is not undone. With four beams, two beams that slip
  together and come back first hold the time base against the other two at quorum 3 or 4, whose packets then
  stay outside packets. More generally, two beams that slip together move the stream at the default quorum of
  2, whatever the number of beams (found by reasoning, not run).
- A slipped beam whose first packet after an outage of every beam lies beyond max_jump of the old time base
  resynchronizes the stream alone, as the first packet after an outage may. The other beams are then LATE up
  to its block boundary: in rob_probe_slip_past_jump_reduced, a listed known issue, they lose 85 spectra where
  a rejoin would have lost 21. Requiring more than one beam for that resynchronization would stop a beam that
  alone survives an outage from moving the stream on.
- While every beam is lost and none is returning, a single packet that lies more than a window behind the
  time base, within max_jump, resynchronizes the stream at its block boundary, as the first packet after an
  outage may. A stale duplicate arriving then therefore starts a new epoch of every beam (found by reasoning,
  not run). It keeps beams that come back behind a silent slipped beam from being LATE for good.
- After an outage of every beam with fewer than Q beams ever coming back, the time base stays provisional, and
  packets of a lost beam behind its window or far ahead of it count as OUTSIDE rather than LATE or AHEAD.
- A lost beam starts no rejoin while its emitter still owes two epoch starts or still sends an old epoch
  (Reorder, section 7.4). This needs slot tokens stalled for beam_timeout cycles; the beam stays lost meanwhile.
- pmt_coi sends a record without a credit after it has waited 1,024 cycles, so behind a host that takes no
  writes a trigger message can wait up to that long for each record queued ahead of it (about 5 ms at the
  full size with the record queue just short of forcing, computed, not run). A record dropped as FIFO_FULL in
  that case keeps its trigger message, whose record sequence then names a record that is not in the ring.
- pmt_coi's beam-block queue holds because pmt_cnd ends beam-blocks at least NUM_FINE_TRIALS x 32 + 23
  cycles apart (asserted as block_done_spacing) and a forced head leaves within that time. In coi_chain_spacing,
  which drives that shortest spacing into a queue of 7 with the host stalled, the head leaves only 6 cycles
  before the next block end, so a longer record path or a shorter block close in pmt_cnd would remove the
  margin. Continuation records that are both vetoed and suppressed, which push two count events each, were
  not driven into that case.
- The stage-1 and stage-2 count ports take one increment per cycle, so pmt_sb1 and pmt_sb2 still lose
  increments when their counters together count more than once per cycle on average for long enough to fill
  a pending count of 65,535 (Dedispersion, section 6 gives the stretch). Only a catch-up of many beam-blocks
  whose reads all fail, beside table writes at the register block's pace, comes near it. Increments of more
  than one at the register block would remove the limit.
- top_dram_timeout_decided and top_dram_invalid_reads depend on the stream pace: the first needs the next
  spectrum decided shortly before the timeout, the second a tile release inside a run of invalid answers.
  The LPDDR5 model serves the tile ID three times in four when both read IDs are ready, and
  top_dram_timeout_decided turns that off (+lpddr5_fair_reads) so that window reads do not time out at its
  short timeout. mem_timeout_decided reads the state of the input writer by its number.
- slang runs with its default and extra warning groups as errors; -Weverything still reports sign-compare,
  arithmetic-width and unused-variable warnings that are not waived.
- pmt_mem.sv (654 lines) and pmt_mem_series_writer.sv (662 lines) are past the 600-line guide.
