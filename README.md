# Piemontite-FRB

Piemontite-FRB is a real-time single-pulse and fast-radio-burst search engine, written as hand-written
SystemVerilog for an ASIC. It takes 32 beams of 1,024-channel 8-bit Stokes-I spectra from one 25GbE MAC stream,
normalizes them, dedisperses every beam over 1,024 trials in two stages with its rings in LPDDR5, runs seven
boxcars, clusters threshold crossings into candidate records and writes them into a host ring. The reference
flow is ASAP7 at 400 MHz (core) and 390.625 MHz (MAC stream).

```
 mac_clk | clk (400 MHz)
         |
 MAC AXIS 64 --> pmt_ing --> pmt_rob --> pmt_nrm --> pmt_mem <==> DRAM AXI4 256
         |                                          ^     ^
         |                               pmt_sb1 <--+     +--> pmt_sb2 --> pmt_box --> pmt_cnd --> pmt_dma --> host AXI4 128
         |                                                                                 :
         |                                                                        (pmt_coi, trigger AXIS 64: not built)
         |  pmt_csr: AXI4-Lite registers, counters, error log, interrupts, table loading (to every unit)
```

## Features

Every unit below is built and runs at the top level, except pmt_coi.

| Unit | What it does |
|---|---|
| pmt_ing | Asynchronous FIFO from the MAC clock with a cross-domain reset handshake, a parser at one 64-bit word per cycle (Ethernet, 802.1Q with port VLAN ID, VID 0 priority-tagged, VID 4095 reserved, IPv4 with header checksum, UDP, beamformer header, FCS error from TUSER), fail-closed admission against a 16-entry binding table, source-move logging, a counter per drop reason |
| pmt_rob | Reorder window of 16 spectra per beam over a shared pool of 17 buffers per beam with a free list, duplicate, late, ahead and out-of-window drops, slides with flagged gaps, lost-beam timeout on the core clock, resync at a block boundary, a quorum time base, re-establishment after an outage or restart, overrun drops with the slot still leaving |
| pmt_nrm | Per-beam, per-channel running mean and variance in ECC RAM, normalization to signed 8 bits (noise at 16 codes, -128 flagged), channel mask, clipping, zero-DM subtraction with a reciprocal table (build option), two channels per cycle |
| pmt_mem | Input and subband rings in DRAM, 256-bit AXI4 manager with one ID per client and 32 reads outstanding (16 for stage 2), bursts split at the ring wrap and 4 KB, ring guards at the maximum delay, first valid block per epoch, bad-slot map, SLVERR/DECERR and timeout handling with ID quarantine and a fatal second timeout |
| pmt_sb1 | Table-driven FDMT per subband on 16 lanes, double-buffered tiles of four subbands, plan table in two banks with a cost check on load, overrun detection |
| pmt_sb2 | Fine-trial summation on 32 lanes, window cache of three groups with continuous read issue, delay table in two banks, invalid propagation per trial group |
| pmt_box | Boxcars of 1 to 64 samples from running sums over a 64-sample history per trial, per-trial baseline and variance without division, S/N as signed 16 bits through a table-and-Newton inverse square root, minimum valid fraction, one result per cycle |
| pmt_cnd | Threshold and per-beam clustering over time, trial and width with 16 open clusters saved and restored per beam, closing one block after the peak's block, records in peak-time order, trigger offers at close |
| pmt_dma | Record FIFO, 128-bit AXI4 writes into the host ring, per-beam drop counts carried in the beam's next record, interrupt coalescing; it never stalls the search |
| pmt_csr | AXI4-Lite registers, two configuration banks with a commit at a block boundary, table-loading windows with bank locking, counters per unit and beam, error log, interrupts, scrub pacing |

Every RAM wrapper instance is protected by SECDED with a scrub port; the flop arrays that are still too large are
listed under known issues. The coincidence veto with its trigger port, and the zero-DM filter, are build
parameters of pmt_top (ENABLE_COINCIDENCE, ENABLE_ZERO_DM). Both options are linted and run end to end
(top_no_coincidence, top_no_zero_dm); without pmt_coi the two coincidence builds are the same design.

## Layout

| Folder | Contents |
|---|---|
| rtl/pkg, rtl/if | Package of sizes and formats, interfaces with modports between units |
| rtl/common | RAM, SECDED, ECC RAM, synchronizer, FIFO, arbiter and inverse square root wrappers |
| rtl/<unit> | Unit RTL and its file list |
| rtl/checkers | Bound SVA checker modules |
| rtl/top | pmt_top with flat ports |
| rtl/pmt_full.f, pmt_reduced.f, pmt_throughput.f | File lists per size |
| dv/unit | Unit testbenches, one folder per unit |
| dv/tb | Class-based top-level testbench |
| dv/model | Transaction-level reference model, frame writer (scapy), pulse injector and brute-force search (NumPy) |
| dv/gen | Generators of the constant tables and of the delay tables that software loads |
| dv/murphi | Murphi models of the reorder protocol and pipeline |
| doc | Interface and datapath specifications, design review |
| include/pmt_regs.h | Register header for software |

## Build and test

The machines of this project carry Verilator 5.052, slang, Yosys with read_slang, and Python 3.11 with NumPy.
The tests write their frames with scapy 2.8.0 (`pip install scapy==2.8.0`).

```
make lint test elab      # the CI command
make test-<name>         # one test; results in build/test/<name>/
make model               # Murphi models (installs rumur), outside CI
make synth               # Yosys at full and reduced size, memory report, outside CI
make pnr                 # OpenROAD flow on ASAP7 at the reduced size, outside CI
make sensitivity robustness  # search targets on the reference model, outside CI
```

`make lint` runs Verilator -Wall and slang on the default build and on each build option (no coincidence, no
zero-DM). `make test` runs every unit and top-level test at the sizes they name, from random initial state with
assertions on, and prints `N passed, N failed`. `make elab` reads the full-size design into Yosys and fails on a
latch, a combinational loop, an undriven or a multiply driven net.

## Measured results

The figures below were measured on the design in this repository. Each names the command that measured it.
The search targets were measured on the reference model, which is bit-exact to the specification; the top-level
tests hold the RTL to that model, record for record, at the reduced size.

| Target (requirements) | Required | Measured | Command |
|---|---|---|---|
| Stage 2 busy at full load, LPDDR5 model 200 ns with random stalls | under 70 % | 64.9 % (token to last fine sample, 4 beam-blocks at the throughput size, warm DRAM start), no spectrum dropped, pool peak 3 of 68 | `make test-perf_throughput` |
| Stage 1 time per beam-block at the widest band (885-1,500 MHz) | within the block period | 36,011 cycles mean of 52,428.8 (69 %) | `make test-perf_throughput` |
| Sensitivity: pulses reaching 90 % of the brute-force S/N | at least 90 % of 200 | 82.5 % at the full per-beam size (missed), with mean_shift 10, variance_shift 10, baseline_shift 8 | `make sensitivity` |
| Robustness: extra candidates above 7 sigma, 1 % loss plus bursts up to 64 | at most 2 over 20 seeds | 0, untouched beams bit-identical (reduced size, 40 blocks per seed) | `make robustness` |
| Latency of the trigger | within 20 ms | not measured: the trigger path is not built | none |
| On-chip memory at full size, with check bits | about 75 Mbit (plan) | 73.41 Mbit in RAM wrappers | `make synth` |
| Layout at the reduced size | routed, no DRC, timing met | not reached: the reduced top is about 1.09 M generic cells, and the flow's synthesis ran out of memory | `make pnr` |

The end-to-end tests (`make test`, tests named top_*) replay frames written by scapy through pmt_top at the
reduced size, with the LPDDR5 model, random host backpressure and random register timing, and compare every
record in the host ring and every counter with the model: dispersed pulses with widths 1 to 64, packet loss,
bursts, reordering and duplicates, a jump of the stream, a beam running ahead, an outage with a dead beam,
sequence wrap, frame faults, zero-DM and both build options, and a reset of each clock domain alone in mid-traffic
with a transfer in the first cycle after it.

## Known issues

Each line gives the issue and its reason.

- pmt_coi (cross-beam veto and trigger messages) is not built. Records go from pmt_cnd to pmt_dma, trigger offers
  are dropped at the top, and the trigger port stays idle, so the latency target is not measured. Record flag
  TRIGGERED marks a cluster whose offer was made.
- The sensitivity target is missed: 82.5 % at the full per-beam size (`make sensitivity`) and 35 % at the reduced
  size. At full size most of the loss is on pulses of width 1 and 2, from the coarse trial shared by a group of
  eight fine trials and the FDMT rounding. At the reduced size a subband spans an eighth of the band, which makes
  that loss larger, and a remainder of about 12 % is not explained yet.
- `make pnr` does not complete and `make synth` does not time the design. The reduced top is far past one layout
  run, so the units must be laid out one by one after they are made smaller. The gate-level run from X was not done.
- Arrays over 4,096 bits outside the RAM wrappers at full size: the zero-DM reciprocal ROM of pmt_nrm, the buffer
  of pmt_rob's window, a beat FIFO of pmt_sb1 and the accumulators of pmt_sb2. The last one also makes Yosys slow.
- A double-bit error in an FDMT plan or delay-table word invalidates the tile or group and is logged, but the word
  is not restored from a second copy, so it stays bad until software reloads the table (review row DR-22).
- A double-bit error in pmt_rob's free list or queue RAM is reported but the corrupted buffer number is still
  used, so spectrum data can be corrupted.
- Scrubbing is off at reset. Units that do not clear their RAMs after reset would report false errors from
  unwritten words if it were on before every word has been written once.
- After a core reset, table writes are refused for 2 x PLAN_DEPTH cycles while pmt_sb1 and pmt_sb2 clear their
  RAMs, and no status bit shows when that ends.
- s_axis_mac_tready falls 2 to 4 mac_clk cycles after reset_n falls, because the request crosses a synchronizer.
  Beats taken in those cycles are discarded and counted as one truncated frame.
- Settings of pmt_box and pmt_cnd in the inactive bank are not locked while blocks in flight still use it;
  software must wait one block after a commit before editing that bank.
- pmt_rob moves the time base only when the quorum of beams has reached a sequence, so after one beam jumps the
  time base lags until a quorum beam's next packet.
- top_lost fails: with a 64-spectrum silence on beam 2 and a 20,000-cycle timeout, pmt_rob counts BEAM_LOST twice
  for the beam where the model counts it once. Records match. The specification does not say whether a beam that
  is already lost is declared lost again.
- The top-level tests do not yet cover a band change with pulses, a double-bit error during a candidate storm,
  DRAM error responses or a maximum-delay pulse across the ring wrap; the model does not model DRAM errors, ECC
  errors, pool overrun or host-ring drops.
- The coverage, formal and mutant targets of the requirements are not built yet.
- slang runs with its default and extra warning groups as errors; -Weverything still reports sign-compare,
  arithmetic-width and unused-variable warnings that are not waived.
- pmt_rob_window.sv is about 780 lines, past the 600-line guide.
