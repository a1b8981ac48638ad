.. =============================================================================
.. design_review.rst : review findings on the architecture and their status
.. =============================================================================

============================
Piemontite-FRB Design Review
============================

1. Method
=========

The architecture was reviewed twice before and during design work, against the requirements only. Each
reviewer worked concrete cases through the plan (operations meeting on one state, full queues, errors and
resets in mid-operation) and recomputed its budgets. Only faults that could be shown with a failing case were
kept. The second review's cases were found by reading and were not run when they were reported.

2. Findings
===========

Rows DR-1 to DR-17 come from the first review and rows DR-18 to DR-22 from the second. Rows DR-23 to DR-26
were found while the coincidence unit, the table copies and the bank locks were designed and tested, rows
DR-27 to DR-29 while the sensitivity loss and the top-level fault runs were worked through, rows DR-30 to
DR-34 in a review of the landed RTL and the plan, rows DR-35 to DR-39 while the units were sized for layout
and the trigger rule was rebuilt, rows DR-40 to DR-54 while layout, timing, coverage, the netlist runs and the
proofs were worked through, rows DR-55 to DR-63 in a second review of the landed RTL against the
specification, row DR-64 while the bank lock was checked against resynchronizations, row DR-65 while the
known issues of the stage count ports were decided, row DR-66 while the time base was checked with beams lost, row DR-67 when the unit
boundaries were listed again by make synth, row DR-68 while outages of every beam were checked, and rows DR-69 to DR-71 while a slipped beam was the first back after such an outage, and rows DR-72 and DR-73 while every block was taken through the layout flow. Each of these was shown with a failing case. The findings
are listed in the following table. The test column names the make target or test that covers the finding, as
run on the design in this repository. A finding whose covering test does not exist yet says so.

.. list-table:: Review findings
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - ID
     - Failing case
     - Severity
     - Fix or reason for none
     - Test or run
   * - DR-1
     - One lost packet of spectrum 100, then 116 arrives: the slide releases 100-115 at once and 116 reuses a buffer that normalization has not read.
     - serious
     - Slot state is kept apart from storage. Buffers come from a shared pool, each with a held bit, and are released only after pmt_nrm has read the spectrum, and pmt_nrm reads two channels per cycle.
     - rob_dr1_reduced, rob_dr1_throughput, nrm_spectra (buffer returned after its last read), Murphi pipeline model (make model)
   * - DR-2
     - A loss burst of 64 spectra puts the next packet outside the window, the timeout never fires and no slot leaves again.
     - serious
     - Common time base, slides up to the maximum jump, flagged release for a beam 16 or more behind, lost-beam timeout, resync at a block boundary, new epoch when the whole stream jumps.
     - rob_burst_reduced, rob_burst_throughput, rob_silent_reduced, rob_jump_reduced, rob_wrap_reduced, Murphi protocol model (make model, bounded depth)
   * - DR-3
     - A dropped read response on one ID makes every later read on that ID receive its predecessor's data.
     - serious
     - One ID per client. A timeout quarantines the ID, invalidates its outstanding reads and counts the late responses back in; a second timeout is fatal with an interrupt.
     - mem_dr3_tile, mem_dr3_window, mem_dr3_write, top_dram_timeout (late response, quarantine, recovery), top_dram_fatal (second timeout). Not run at the top level: timeouts on the window-read and write IDs.
   * - DR-4
     - A band change mid-run lets stage 2 read series written under the old plan, or never written, and random DRAM counts are summed as valid.
     - serious
     - Commit block carried in the tokens, new epoch on a table change, flagged reads before the first valid block without DRAM access, coarse count above 32 invalid, boxcar history and statistics reset at an epoch start.
     - mem_epoch, mem_basic (monitor fails on a read of an unwritten address), sb2_invalid, box_basic, csr_regs, rob_commit_reduced, top_commit_band (band change with pulses before and after), top_commit_threshold
   * - DR-5
     - A MAC-only reset in mid-frame moves the write pointer to 0 and an old frame's tail is accepted with a clean TUSER.
     - serious
     - Resets are synchronized across the domains and the FIFO leaves reset through a pointer handshake. TREADY is low meanwhile and the core side discards to the next frame start.
     - common_async_fifo, ing_frames, ing_random, ing_channel_blocks, top_reset_mac, top_reset_core, top_coi_reset
   * - DR-6
     - Series rings of 4,608 bytes make about 2,000 stage-2 bursts per block cross a 4 KB boundary.
     - serious
     - pmt_mem splits every burst at the ring wrap and at 4 KB.
     - Assertion on every AR and AW in the pmt_mem checker, LPDDR5 model fails on a crossing burst, mem_basic (672 split bursts)
   * - DR-7
     - Fetching a group's windows only during the previous group takes about 336 cycles against 256, so stage 2 runs near 82 % busy.
     - serious
     - A window cache of three groups with continuous read issue and 16 reads reserved for stage 2.
     - perf_throughput (stage 2 busy 65.7 % at the throughput size), sb2_throughput
   * - DR-8
     - The 4-beam, 256-channel layout with 1,024 trials carries about 7 Mbit of boxcar history.
     - serious
     - The reduced size has 128 fine trials and the RAM wrappers map to macros.
     - Reduced size in pmt_pkg. make synth and make pnr: see the measured results in the README.
   * - DR-9
     - A strong low-DM impulse keeps its cluster open for 64 blocks and swallows a later real pulse inside its smear.
     - serious
     - A cluster closes at the end of the block after its peak's block, later events start a continuation cluster, records leave per beam in peak-time order.
     - cnd_smear
   * - DR-10
     - A slot whose buffer was overwritten never leaves, which breaks exactly-once.
     - minor
     - A packet that finds no free buffer is dropped and counted, and its slot still leaves flagged.
     - rob_overrun_reduced, rob_overrun_throughput, exactly-once assertion in the pmt_rob checker
   * - DR-11
     - The ring guard uses the ring depth, so a read exactly K blocks behind reads the slot being written.
     - minor
     - The guard uses the configured maximum delay, at most K-2 blocks, and the loaders reject tables beyond it.
     - mem_dr11, sb2_tables, guard assertions in the pmt_mem checker
   * - DR-12
     - With the host ring full, the record meant to carry the drop flag is itself dropped.
     - minor
     - Drop counts are kept per beam and carried in that beam's next written record.
     - dma_ring, cnd_storm, top_ring_full
   * - DR-13
     - A double-bit error in one subband's window leaves 31 of 32 subbands above the valid fraction, so candidates are emitted.
     - serious
     - Corrupt data is invalid, not flagged: the whole trial group of that block is invalid and no box that includes it gives an S/N.
     - sb2_ecc, sb2_invalid, box_basic, box_ecc. Not run: the same error during a candidate storm at the top level, because the window cache has no specified word layout to inject into.
   * - DR-14
     - The stage-2 slack was taken as 2,458 cycles instead of 3,932.
     - minor
     - Budget corrected.
     - perf_throughput
   * - DR-15
     - The FDMT history costs about 1.53 N(s)^2 per tile and single-beat tile reads make stage 1 latency-bound.
     - minor
     - Cost formula from the loaded plan, checked on load, and 4-beat tile reads.
     - sb1_tables (budget rejection), sb1_overrun, perf_throughput (stage-1 time per beam-block at the widest band)
   * - DR-16
     - SRAM sizes left out the SECDED check bits.
     - minor
     - Sizes include check bits.
     - make synth memory report (see the README)
   * - DR-17
     - Records sent in end-time order are out of peak-time order.
     - minor
     - Records of a beam leave in peak-time order.
     - cnd_order, records_in_peak_order assertion in the pmt_cnd checker, time-order check in the top-level scoreboard
   * - DR-18
     - One beam whose source slips 64 ahead moves the time base, and the other 31 beams then drop their correct packets as late.
     - serious
     - The time base moves only when a quorum of beams has reached a sequence. A beam more than a window ahead is counted and logged and its packets beyond the window are dropped.
     - rob_hijack_reduced
   * - DR-19
     - After a link outage with one dead beam, or a beamformer restart at sequence 0, no beam ever resynchronizes.
     - serious
     - A quorum of beams sending consistent sequences outside the window re-establishes the time base at the next block boundary. The lost-beam timeout runs on the core clock.
     - rob_outage_reduced
   * - DR-20
     - Interference crossing a block boundary triggers from one beam before the others reach the threshold.
     - serious
     - The trigger offer is made when the cluster closes, with its final peak, and pmt_coi vetoes the record and its trigger on the same peak cell, read once per record.
     - cnd_basic and every cnd test (offers compared at close), coi_decide, top_coi_rfi, top_coi_boundary (see DR-24)
   * - DR-21
     - Loading the next table overwrites the bank that blocks in flight still use.
     - serious
     - A bank stays locked until the last token using it has retired. Writes and commits into a busy bank are rejected and logged. The search-settings bank is locked the same way (see DR-23).
     - csr_regs, sb1_tables, sb2_tables
   * - DR-22
     - A double-bit error in a table word invalidates the same tile of every beam in every later block until software reloads the table.
     - serious
     - Each plan and delay-table word is held in two SECDED copies. A double-bit error in one copy is served from the other and written back, counted (TABLE_REPAIRS) and logged, so no tile or group is lost. With both copies bad the tile or group is invalid and logged.
     - sb1_ecc, sb1_ecc_both, sb2_table_ecc, sb2_table_ecc_both, common_ecc_ram_mirror
   * - DR-23
     - After a commit flip, blocks of the old bank already released by pmt_rob but not yet accepted by stage 1 or stage 2 are covered by neither PLAN_BUSY nor DELAY_BUSY, so software can overwrite settings they will still read.
     - serious
     - STATUS.BANK_BUSY is set when a commit is accepted and clears once no slot token or beam-block of the old bank is left between the slot port of pmt_rob and the retirement in pmt_cnd, the last reader (Registers, section 4.2, and DR-64). Writes to the inactive bank and a new commit are rejected and logged meanwhile.
     - csr_regs, csr_bank_lock
   * - DR-24
     - Interference from spectrum 156 to 163 in all four beams, strongest in beam 0, is vetoed on its main clusters, but the tail of beam 0's wide boxes opens a continuation cluster whose peak cell only beam 0 marks, and it triggers.
     - serious
     - A record with CONTINUATION set never triggers. Its offer is counted as held off, so a continuation cannot trigger on the tail of an event whose head was vetoed. Counting the neighbouring cells or the cluster's extent was not chosen, because it multiplies the map reads per record and still misses a tail beyond the neighbourhood. The rule costs real triggers (DR-28).
     - top_coi_boundary, coi_decide
   * - DR-25
     - A double-bit error in a reorder free-list or queue entry leaves a corrupted buffer number in use, so a later spectrum overwrites a buffer that another slot still holds.
     - serious
     - The free list is gone (DR-32). A queue entry has a second protected copy holding its beam and buffer, so a damaged entry is dropped, its buffer released and its slot leaves once, flagged, counted (QUEUE_ERROR) and logged.
     - rob_ecc_reduced, rob_ecc_both, top_ecc_reorder, top_queue_faults, Murphi protocol model (make model)
   * - DR-26
     - A coincidence-map word cleared after reset carries block 0, which reads as newer than any block at or above 2^26, so marks near the sequence wrap are thrown away.
     - minor
     - Map words carry a USED bit that the clear writes as 0, and an unused word holds nothing for any block.
     - coi_decide, top_wrap, top_wrap_burst
   * - DR-27
     - A pulse that spans a block boundary enters the baseline and variance of its trial, which its own later boxes then use, so wide pulses lose S/N.
     - serious
     - A trial with an event in a block keeps its baseline and variance, for at most hold_limit blocks in a row, so a trial with events in every block still updates (Datapath Specification, Detection, section 3.5).
     - model_selftest, box_basic, top_pulses (hold_limit 2), make sensitivity
   * - DR-28
     - A continuation never triggers (DR-24), so a real pulse whose cluster opens as the continuation of a vetoed cluster, or whose head cluster stayed below trigger_threshold, gets no trigger message. top_pulses (beam 0, spectrum 275) and top_loss (beam 3) show it against the model.
     - serious
     - Replaced by the chain rule of DR-30 and DR-31. top_loss beam 3 now gets its messages. In top_pulses the record of beam 0 at spectrum 275 (peak 288) is vetoed on its own count, because that case places pulses in all four beams in the same cells, so no message is due there under any rule.
     - top_loss, top_pulses, coi_chain
   * - DR-29
     - Several ECC corrections reported in one cycle by the RAMs of one unit reach the register block as one, so ECC_CORRECTED undercounts.
     - minor
     - The scrub port carries counts. Every unit adds up the reports of a cycle into a registered count, and the register block adds the count, so no report waits in a queue and none is lost.
     - common_scrub_report, sb1_tile_scrub (32 corrections in one cycle), sb2_accumulator_scrub, sb2_cache_scrub, coi_decide, top_ecc_scrub_control
   * - DR-30
     - Interference vetoed at its head (S/N 30) in beam 0 leaves a tail two blocks long. It opens continuation C1 (S/N 9, not offered) and then C2 of C1 (S/N 8.5), whose peak cell only beam 0 marks. A rule that looks one link back, or that measures the span from the head's end alone, lets C2 trigger, since C2 lies at least 65 samples past the head's end.
     - serious
     - pmt_cnd links each continuation to its parent and gives every record a chain number. pmt_coi keeps a chain table (64 entries per beam, SECDED RAM) with the head's outcome (settled when triggered, held off, vetoed or COUNT_UNKNOWN), peak S/N and end. A continuation is suppressed while its peak lies within the chain's end plus 64 samples and its S/N does not exceed the head's, and a suppressed continuation moves the chain's end to its own (Coincidence section 3.5).
     - coi_chain, coi_decide, top_coi_boundary
   * - DR-31
     - Vetoed interference at S/N 40 in beam 3, then a real pulse at S/N 12 one block later in overlapping trials, opens as a continuation and gets no trigger.
     - serious
     - A continuation beyond the chain's span, or stronger than its head, is judged on its own and becomes the chain's reference. A weak head's tail that crosses trigger_threshold triggers once.
     - coi_chain, coi_decide, top_loss
   * - DR-32
     - A sweep that returns a quarantined reorder buffer once no slot refers to it races a buffer taken at a header whose slot is written only at the end of the frame, and a buffer lost with a damaged free-list word cannot be identified at all. Under uninterrupted input a pool rebuild never happens.
     - serious
     - A held bit per buffer, set at the take and cleared only by an explicit release (packet not placed, pmt_nrm done with the buffer, or a dropped queue entry with a readable copy), allocation by a two-stage find-first over the bitmap, and the buffer number mirrored in the queue copy. An entry lost in both copies is repaired once the queue has drained past it, so only its slot is lost. The lost-beam timeout was not used for that case, because a beam that keeps receiving packets never times out.
     - rob_ecc_reduced, rob_ecc_both, rob_log_stall, top_queue_faults (12 queue errors at the full-load pace, no overrun), top_queue_both, top_overrun, bound SVA on ownership, Murphi protocol and pipeline models (make model). No formal proof of ownership yet.
   * - DR-33
     - CI at 99 CPU-minutes needs at least 50 minutes on a two-core machine before the new tests, and coverage run as a second pass of the test list adds as much again, close to the two-hour limit of a CI run.
     - serious
     - The test list runs once, instrumented for coverage (make coverage). The two build-option pmt_top tests are built without coverage, tests compile at -O1, unit testbenches build without the precompiled header so that mutant builds reuse cached objects. The eight-core run takes 23.6 minutes and 182 CPU-minutes, so two cores need at least 91 minutes, still past the 80-minute aim (README known issues).
     - .ci/run on eight cores; not timed on two cores
   * - DR-34
     - Units laid out one by one with only the top's port delays leave every unit port without minimum and maximum delays, and paths between units are never timed.
     - serious
     - One unit SDC gives every unit port minimum and maximum delays from a written boundary budget (40 % of the period for the driver, 60 % for the receiver), and make synth lists every unit-to-unit signal that is combinational on both sides. The register block now registers every unit's log and count port, and pmt_rob drives commit_passed from a flop. The other pairs are listed in the README.
     - make synth-unit, make synth (boundary table)
   * - DR-35
     - make synth treated RAM wrappers of 4,096 bits or less as black boxes, although the layout flow maps them to flops, which hid about 290,000 cells of pmt_sb2 (its 32 window caches).
     - medium
     - Wrappers up to 4,096 bits are mapped to flops in make synth and make synth-unit.
     - make synth-unit UNIT=pmt_sb2
   * - DR-36
     - At the reduced size pmt_sb1 was 250,898 cells and pmt_sb2 149,772 against the 50,000-cell layout budget, because each lane decoded a whole 266-bit tile word and the accumulators were flops.
     - serious
     - Tile beats are encoded once and each lane decodes one 32-bit granule (pmt_ecc_ram_granule), the accumulators and the window cache sit in granule-coded RAMs. Now 112,424 and 60,175 cells, still over the budget.
     - sb1_*, sb2_*, perf_throughput, top_ecc_tile, top_ecc_window, make synth-unit
   * - DR-37
     - m_axi_dram_wready reached spectrum.ready through two gate levels (184 ps of slack against 375 ps), and the configuration port reached the baseline shifter of pmt_box in the same cycle (310 ps).
     - serious
     - A two-entry stage sits between the spectrum stream and W, and the baseline shift is registered with the trial totals.
     - mem_*, perf_throughput, box_*, make synth-unit UNIT=pmt_mem (494 ps)
   * - DR-38
     - A top-level queue fault was written one cycle before the staged RAM write of its push, which overwrote it, so no entry was dropped and top_ecc_reorder compared the wrong expectation.
     - minor (testbench)
     - The testbench writes the error after the staged write, as the Memories part of the specification now states.
     - top_ecc_reorder, top_queue_faults, top_queue_both
   * - DR-39
     - A chain that lives for more than 64 records of its beam loses its chain-table entry, so its tail is judged on its own.
     - minor
     - None yet. Keying each entry by its parent's record number would keep it, at the cost of a specification and model change.
     - none
   * - DR-40
     - With the MAC and core clocks up to two edges apart, an acknowledge still in the synchronizer from an earlier reset handshake released a new MAC-side reset before the read side had cleared. After a further MAC reset the read side ran on a stale write pointer and handed the parser an entry that was never written.
     - serious
     - A four-phase handshake led by the write side that no reset withdraws. The request rises only after the acknowledge is seen low, the write pointer clears only on the current acknowledge, an edge before the request drops, and the read side leaves only on a low request with the write pointer at zero. The request and acknowledge flops are not reset, because clearing either could withdraw half of a handshake (README known issues).
     - make formal-async_fifo.unbounded (both clocks and both resets free at every solver step), common_async_fifo, ing_*, top_reset_mac, top_reset_core, top_reset_mac_twice
   * - DR-41
     - After a commit the stream stops between observations and no beam retires a beam-block of the new bank, so STATUS.BANK_BUSY never clears and the inactive bank cannot be loaded without a core reset.
     - serious
     - pmt_csr counts each bank's beam-blocks from the slot port of pmt_rob to their retirement in pmt_cnd, and BANK_BUSY clears three cycles after the old bank has nothing in flight (Registers, section 4.2). A partial beam-block that pmt_mem abandons leaves the count when the next beam-block of its beam starts, so no beam-block is left counted that will never retire.
     - csr_bank_lock, top_commit_band, top_commit_threshold, top_bank_busy_stop
   * - DR-42
     - pmt_box could start a trial's history read with three of its four log entries queued. That read can log two entries and cannot be held once started, while the specification placed the hold only at four.
     - minor
     - The specification states the design's limit (sample 0 of a trial is held while three or more entries are queued) with its reason.
     - box_log_hold, shown to fail on copies of the design that hold one entry earlier or later
   * - DR-43
     - 25 cover points were excluded, most of them fault kinds that no end-to-end case reached, although a stimulus at the ports can cause them.
     - medium
     - Top-level cases for each kind that the ports can cause (top_config_faults, top_port_faults, top_coi_chain_read, top_ring_geometry). The seven exclusions left name the unit case that raises the kind and the reason that no case at the ports reaches it.
     - make coverage
   * - DR-44
     - Every record offered to pmt_dma gives exactly one count event and the count port drains one event per cycle, so the three count queues together never hold more than nine events and the COUNT_LOST path of their 16 entries can never be taken.
     - minor
     - None. The path is kept as a guard, and the coverage exclusion gives the arithmetic.
     - none (dma_count_lost exclusion)
   * - DR-45
     - At the reduced size make synth-unit gave pmt_mem 103,723 cells, pmt_nrm 52,417, pmt_rob 72,370, pmt_cnd 66,903, pmt_csr 62,277 and pmt_sb2 69,034 after buffering, against the 50,000-cell budget of one layout run, because queues and tables of a few thousand bits were flops (the read-port queues of pmt_mem, the reorder queue and its copy, the error log, the window parameters of pmt_sb2) and wide indexed writes built whole-array multiplexers.
     - serious
     - A RAM wrapper instance can place a small array on the platform's register-file macros (MACRO_MIN_BITS), and a SECDED queue on such a RAM keeps the cycle behaviour of a FIFO in flops (pmt_ecc_fifo). The cluster table forms the joined cluster once through one read port, the register banks are written under constant indices, and the pmt_sb2 accumulators are sized to the subband count. pmt_nrm, pmt_rob, pmt_cnd, pmt_csr and pmt_sb2 are now within the budget. pmt_mem is 66,628 cells after two attempts and stays over (README known issues).
     - make synth-unit per unit, common_ecc_fifo, syn_ram_macros, the unit and top-level tests of each unit
   * - DR-46
     - pmt_sb1 was 112,103 cells and pmt_box 109,382, because the writer's beat queue of pmt_sb1 was 4,800 flops and each of its 32 work-buffer wrappers had its own encoders and scrub walker, and the seven bit-exact S/N lanes of pmt_box alone take 57,148 cells.
     - serious
     - The beat queue sits in a SECDED register file, the sixteen first work copies share one wide RAM, and one walker scrubs the 32 tile copies (79,848 cells). The trial copy of the history and the result queue of pmt_box sit in SECDED register files (94,714 cells). Both stay over the budget after two attempts. pmt_box would need an S/N arithmetic that is no longer bit-exact to the present specification, which is not done.
     - make synth-unit UNIT=pmt_sb1, make synth-unit UNIT=pmt_box, sb1_*, box_*, perf_throughput
   * - DR-47
     - The pmt_dma layout misses setup by 50.8 ps at WC and 26.1 ps at BC on reset to record.ready: the unit drives ready as !reset, and the boundary budget gives the reset port 40 % of the period and the ready port 60 %, which leaves nothing for the gate. The same pattern (a port valid or ready gated by !reset) stands in pmt_cnd, pmt_box, pmt_sb1, pmt_sb2, pmt_mem, pmt_csr and pmt_coi.
     - serious
     - Each output between units that reset closed through logic, and each take behind it, is gated by a flop of reset instead. A cone search from every unit's reset port found them in pmt_cnd, pmt_box, pmt_sb1, pmt_sb2, pmt_mem, pmt_csr and pmt_coi besides pmt_dma; pmt_rob and pmt_nrm had none. The output closes from the second cycle of reset and opens in the second cycle after it (Interface Specification, section 2). Chip ports keep their gate on the reset input, which is their ARESETn, within the chip share of the period. pmt_dma was not laid out again.
     - dma_ring (a record offered in the first cycle after reset is taken one cycle later), formal dma, top_reset_core, top_reset_mac, top_reset_mac_twice, top_coi_reset, top_pulses, make pnr PNR_UNITS=pmt_dma (no negative setup or hold slack at WC or BC, also with pmt_cnd)
   * - DR-48
     - The simulation twin of the asynchronous FIFO proof took the tag of the first word after a read-side hold from the write count at the write side's release. A MAC reset right after a handshake, with the first new word not yet read, moved that count, so a correct read failed read_written in top_reset_mac_twice.
     - minor (checker)
     - The twin takes the write count in the last cycle of the read-side hold, because the write side stops within a few cycles of the hold and runs again only after the read side has left it. The proof, which carries a tag in every word, was not affected.
     - top_reset_mac_twice, top_reset_mac, top_reset_core, common_async_fifo
   * - DR-49
     - The read-port proof (mem_read_port, abc pdr) passed in 25 s on one machine and ran past its 2,400 s limit in a CI run, after the read port's queues moved into the SECDED queue wrapper. Its only assertion, the burst limit, is not inductive over the queues' data bits, and how long pdr takes to find the missing invariant varies from run to run.
     - serious (CI)
     - The harness also asserts that its own burst count equals the port's (count_matches_port), which makes the limit inductive. The proof now passes in about 5 s, and a deliberately wrong form of the strengthening fails.
     - make formal
   * - DR-50
     - make synth-unit of the merged tree left pmt_sb1 with 101 ps of slack against the 375 ps required, on the path from u_fetch to tile_read.req_seq: a subtract and an add on the slot history in the output cone (26 levels).
     - serious
     - req_seq comes from its own counter flop, loaded when the reads of a block start and counted up with each accepted request, with the same values in the same cycles.
     - make synth-unit UNIT=pmt_sb1 (511 ps), sb1 unit tests, top_pulses, perf_throughput
   * - DR-51
     - make synth-unit left pmt_box with 314 ps, from the read of the result meta queue through the trial-context lookup to the box port (16 levels), in the whole unit and in its partition pmt_box.core.
     - serious
     - The oldest result's sample and trial fields wait in an output register, so every field of the box port comes from a flop. The queue is one entry shorter, so the depth and the latency stay as specified.
     - make synth-unit UNIT=pmt_box and UNIT=pmt_box.core (592 ps), box unit tests, top_pulses
   * - DR-52
     - make synth-unit left pmt_dma with 374 ps, from cfg_output.ring_entries through the wrap compare and then the consumer compare into the record FIFO (28 levels).
     - minor
     - The ring-full check compares both wrap outcomes with the consumer index in parallel. Logic only, the behaviour is unchanged.
     - make synth-unit UNIT=pmt_dma (452 ps), dma_ring
   * - DR-53
     - The buffered netlist that OpenROAD writes after repair_design left constant assignments out, so nets tied to a constant were undriven in the gate-level runs (pmt_rob scrub.corrected[6:4] read Z).
     - minor (flow)
     - Synthesis maps constants onto the ASAP7 tie cells, as the layout flow does. Tying undriven bits to zero instead was tried and dropped, because it gave an unused port of pmt_nrm a second driver.
     - make netlist-reset on every unit
   * - DR-54
     - pmt_coi took record_in, offers, marks and block_done from pmt_cnd without a register, while pmt_cnd drives some of them from logic, so the boundary had signals combinational on both sides.
     - moderate
     - pmt_coi registers these inputs and drives its ready from its own flop. The trigger message leaves one cycle later (11 cycles after block_done instead of 10), which the Coincidence specification and coi_decide state.
     - make synth-unit UNIT=pmt_coi (763 ps, no record_in or offer port left unregistered), coi unit tests, top_coi_backpressure, top_coi_deadline, top_pulses
   * - DR-55
     - With fewer live beams than the quorum Q, the time base never moved again: a lost beam counted neither as reaching a sequence nor as agreeing, so every packet of the live beams was dropped as AHEAD and then as outside, and no resynchronization could restart the stream. With Q = NUM_BEAMS one dead beam was enough.
     - serious
     - The quorum in force is max(1, min(Q, L)), with L the beams whose beam_lost bit is clear, taken at the header lookup for both the time base and the resynchronization (Reorder, sections 5 and 9). A beam that jumps ahead still moves the time base only with Q - 1 others while Q beams are live.
     - rob_quorum_reduced, top_quorum (Q = 2, 3 and 4 with all but Q - 1 beams silent), top_ahead, top_outage, top_lost, make model
   * - DR-56
     - A NEW_EPOCH commit whose COMMIT_BLOCK had already passed marked no slot with epoch_start, because only slot COMMIT_BLOCK x 32 was marked and only while the commit was pending, and the commit completed at once. The new tables then worked on statistics, history and clusters of the old epoch.
     - serious
     - Each beam owes the epoch start to its first block-boundary slot of the new bank until that slot leaves, also after the flip (Reorder, section 7.4).
     - rob_commit_passed_reduced, top_commit_passed
   * - DR-57
     - In the same case the rest of the beams' current block carried the new bank while stage 1 kept the old bank for the block, so pmt_nrm changed its mask, clip level and zero-DM inside a block.
     - serious
     - A block that a beam has begun when commit_pending rises keeps the current bank to its end, and the commit passes only once no beam is inside such a block (Registers, section 4.2, Reorder, section 7.5). The checker asserts that a beam's bank changes only at a block boundary.
     - rob_commit_passed_reduced (assertion bank_kept_within_block), top_commit_passed with a channel mask in the new bank and a pulse in the rest of the block
   * - DR-58
     - pmt_mem issued an input-ring burst that the input writer had decided before an ID-0 timeout on the quarantined ID in the cycle after the timeout.
     - moderate
     - The input writer's burst request is gated by the quarantine, as those of the series writer and the read ports are.
     - mem_timeout_decided, top_dram_timeout_decided (assertion input_held_in_quarantine)
   * - DR-59
     - pmt_sb1 and pmt_sb2 kept one pending count per counter with the beam of the newest event, so increments of one beam were counted under the beam of a later event, and a pending count at 15 dropped further increments.
     - moderate
     - Pending increments of a per-beam counter wait as two runs in arrival order, each with its beam and its count, and the count port serves the counters round robin (Dedispersion, section 6). A checker asserts that no increment is lost.
     - sb1_invalid_beams, sb2_invalid_beams, top_dram_invalid_reads
   * - DR-60
     - pmt_coi released the records of a block one per cycle without any ready from pmt_dma, which writes a record every two cycles at best, so a block with more than about 32 records overflowed the record FIFO of 16 and lost records as FIFO_FULL while the host took every write.
     - serious
     - pmt_coi sends records on credits returned by pmt_dma and holds the rest in its record queue. A record goes without credit only when pmt_coi's own queues run short or it has waited 1,024 cycles, so a stalled host never holds the search (Coincidence, section 5, Host ring, section 3).
     - coi_dma, top_coi_record_burst, make formal (dma: credits_match_room, credited_record_taken)
   * - DR-61
     - pmt_ing logged a frame of more than 65,536 bytes with a length of 65,528 plus its last beat, because the beat count saturates at 8,191.
     - minor
     - A flag marks a frame whose beats ran past the counter, and its length is logged as 0xFFFF (Ingest, section 3).
     - ing_frames (frames of 65,536, 65,537 and 65,543 bytes)
   * - DR-62
     - pmt_async_fifo left its handshake request and acknowledge without reset. In about one power-up in three the acknowledge started high with the read side holding, a half handshake ran before the real one, and TREADY rose in MAC cycle 15 or 16 instead of by cycle 14.
     - moderate
     - The handshake is carried by one Gray phase counter per side, and a side steps only in answer to the other. A reset steers its own side's phase into the handshake and never sets it, so the phases keep no direct reset, and Ingest section 7 says why. tb_async_fifo starts from every value of the handshake flops and meets the bound (worst MAC cycle 11).
     - common_async_fifo (power-up case), make formal (async_fifo.unbounded); netlist_reset_pmt_ing still fails (known issue)
   * - DR-63
     - The read side's holding and acknowledge bits crossed in one synchronizer and changed on the same edge at the end of every handshake. With skew between them the write side could see the acknowledge fall first, start a needless second handshake and miss the TREADY bound (up to MAC cycle 25 with 600 ps of skew).
     - moderate
     - Each phase crosses in its own synchronizer and changes one bit per step, and the write side never decides on the order of two bits. The proof gives every synchronizer bit a free delay of two or three edges.
     - common_async_fifo (skew cases of 600 and 2,500 ps, worst MAC cycle 7), make formal (async_fifo.unbounded)
   * - DR-64
     - A commit of bank 0 from block 3 is pending, and the stream jumps back to block 2 twice, leaving beam 3 and then beam 0 behind spectrum 96. Every beam retires a beam-block of bank 0 before the flip, so the retirement rule cleared STATUS.BANK_BUSY at the flip while block 2 of the third pass, stamped with bank 1, was still in the pipeline. 225 writes of the reload of bank 1 returned SLVERR on PLAN_BUSY or DELAY_BUSY, and the plan load ended with PLAN_ERROR. A search-settings write reaching bank 1 while only pmt_nrm, pmt_box or pmt_cnd held such a beam-block would have been accepted.
     - serious
     - The retirement rule is removed, and only the in-flight count of the old bank clears BANK_BUSY (Registers, section 4.2). Reading each unit for the ways a beam-block leaves the pipeline found one that never retires, the partial beam-block that pmt_mem abandons, and the count already drops it. The pmt_csr checker asserts that the inactive bank has nothing in flight while the lock is clear, that a slot of the inactive bank is presented only while it is set, that the lock ends once the old bank has drained, that every spectrum that starts no beam-block follows its predecessor, and that pmt_cnd retires exactly the beam-blocks counted, in order per beam and under their bank.
     - top_bank_busy_resync, top_bank_busy_stop, csr_regs (a slot of the old bank waiting behind retirements of the new bank on every beam), csr_bank_lock
   * - DR-65
     - With every tile read of four beams answered invalid without a gap, and a plan word written outside a load every three cycles (the register block's pace), the run of 63 increments of INVALID_READS in pmt_sb1 filled within one tile and lost increments. A long backlog of one beam could also meet a third beam while two runs waited.
     - moderate
     - INVALID_READS, the only per-beam counter that can count in every cycle, keeps one count per beam, and it and the counters without beams hold 65,535 increments each (Dedispersion, section 6, which also gives the stretch that would still fill a count). The slow per-beam counters keep their two runs of 63.
     - sb1_invalid_stream, sb1_invalid_beams, sb2_invalid_beams, top_dram_invalid_reads
   * - DR-66
     - With fewer live beams than the quorum, lost beams still counted as reaching a sequence. With quorum 2, beam 0 alone live and beams 1 to 3 lost, a packet of lost beam 2 56 spectra ahead moved the time base alone, and 31 of beam 0's next 32 packets were dropped as LATE. Also, the time base moved only to the sequence of an arriving packet, so after a loss lowered the quorum in force the first packet of a live beam one spectrum past the others was dropped as AHEAD.
     - serious
     - Only counting beams (not lost, or every beam while all are lost) move the time base and count for a resynchronization, and at each packet the time base moves to the newest sequence within ROB_WINDOW behind it that the quorum in force of counting beams has reached (Reorder, sections 5 and 9). The bound checker computes the expected step from the reaches at the lookup.
     - top_rob_lost_ahead, top_rob_quorum_fall (quorum 3 and 4), rob_lost_ahead_reduced, rob_lost_quorum_reduced, rob_lost_outside_reduced, rob_lost_bridge_reduced, rob_window_step_reduced, rob_rejoin_counts_reduced, model_selftest, make model
   * - DR-67
     - 59 unit-to-unit signals were combinational on both sides of their boundary (decoded from flops in the driving unit, more than one gate before a flop in the receiving one), against the rule that every signal between units is registered on at least one side: the event-log handshakes of all ten units, the status inputs of the register block, the slot port of pmt_nrm, the fine and box ports of pmt_box, and the stage-1 and stage-2 request, series, done and token handshakes with pmt_mem.
     - moderate
     - pmt_csr registers its log ports and status inputs on entry, pmt_nrm and pmt_box drive their readies from flops, and the other ports pass through a two-register port stage (pmt_port_stage) whose valid, data and ready are flops. The spectrum port from pmt_nrm to pmt_mem is registered on entry to pmt_mem by a two-entry input stage (pmt_input_stage) whose ready is a flop and whose inputs meet one gate before their flops, because an output queue in pmt_nrm took that unit over the cell budget.
     - make synth (syn/synth_summary.py), common_port_stage, the csr, nrm, box, sb1, sb2 and mem unit tests, top_pulses, top_reset_core
   * - DR-68
     - After an outage of every beam, every beam counted until the first beam reached its rejoin slot, because a rejoining beam still has its beam_lost bit set. With quorum 2, beams 0 and 1 back at s0 + 43 and in their rejoin, beam 2 back 50 spectra ahead moved the time base alone, and 190 of the 192 packets that beams 0, 1 and 3 sent after the outage were dropped as LATE.
     - serious
     - While every beam is lost, the counting beams are the returning beams, the rejoining beams with an accepted packet within beam_timeout, and L is their number. Every beam counts only while none is returning. A returning beam that falls silent stops counting after the timeout, so it cannot hold the time base for the beams that come back after it (Reorder, sections 5 and 8).
     - top_rob_outage_slip, rob_outage_slip_reduced, rob_returning_silent_reduced, model_selftest, make model
   * - DR-69
     - After an outage of every beam, with quorum 3 and the source of beam 1 35 spectra ahead, beam 1's packet came back first and set the time base alone. The windows of beams 0, 2 and 3 were pushed 15 behind it, and a LATE packet starts neither a rejoin nor a resynchronization, so all 192 packets that they sent after the outage were dropped (also at quorum 2 and 4 with slips of 34 to 51). A slipped beam back first behind the others held them AHEAD in the same way.
     - serious
     - After an outage of every beam the time base is provisional until a packet's lookup finds Q carrying beams (live or returning). Under the provisional rules a lost beam that is not returning turns a packet behind its head, or more than a window ahead of a base that a beam carries, into an outside packet, and C + 1 such beams that agree resynchronize the stream at their block boundary, C being the number of carrying beams. A move of T then clears only the counting beams' outside records. LATE packets before N count as accepted for the timeout until the beam's head first moves, so the beams are not declared lost on their way to N (Reorder, sections 5, 6 and 9).
     - top_rob_slipped_first, rob_slipped_first_reduced (quorum 2, 3 and 4, and a slipped beam behind), rob_outage_first_reduced, rob_probe_* (PROBE_SCENARIOS, of which rob_probe_slip_past_jump_reduced is a listed known issue), model_selftest, make model
   * - DR-70
     - After the first resynchronization, whose start slot N stayed in the window because its packet was an outside packet, every beam sent N + 1 to N + 15 and then fell silent. The rejoin of the first beam back found the start of N unsent and set no mark, so its slot R left without epoch_start although slots with data lay between N and R, and pmt_nrm kept the statistics of the old stream.
     - moderate
     - The emitter keeps two marks per beam, so R is marked also when an earlier start is unsent. No mark is free only while both are in use or the beam still ends an old epoch, which needs slot tokens stalled for beam_timeout cycles, and the lost beam then starts no rejoin (Reorder, sections 7.4 and 8).
     - rob_rejoin_mark_reduced, rob_marks_busy_reduced, rob_outage_slip_reduced, rob_returning_silent_reduced, top_rob_outage_slip
   * - DR-71
     - With quorum 3, beams 2 and 3 resynchronized the stream at N = 64 while the windows of the ended epoch still held 53 to 68. The emitter was still sending the old epoch when the new packets of 64 and 65 reached the data queue, and because a queue entry names only beam and sequence, they left in the old epoch's slots 64 and 65 with their buffers, and the new epoch's slots left flagged.
     - serious
     - Every queue entry carries the parity of its epoch, set by the walk (the old epoch's while the walk still empties its window), and the emitter sends an entry only in its own epoch (Reorder, section 7.2).
     - top_rob_resync_overlap
   * - DR-72
     - Unit-to-unit port delays referred to the ideal clock edge. After CTS the registers of pmt_coi see the clock about 250 ps late, so every registered input failed hold by up to 185 ps (4,237 endpoints), and hold repair stopped at its buffer limit after 9,044 buffers, in pmt_coi and in pmt_csr. The same reference gave every input path the insertion delay as extra setup time, which pmt_rob's layout needed (328.5 ps of setup missing against the clock at a register).
     - serious
     - The delays of unit-to-unit ports refer to the clock at one register of the unit, as a neighbouring unit on a balanced chip tree launches and captures them, with the same shares of the period (Synthesis and Layout Flow, section 1). pmt_coi then needed 1,711 hold buffers at CTS. pmt_ing, pmt_dma, pmt_cnd and pmt_rob were not laid out again with it.
     - make pnr (pmt_coi, pmt_box.snr_high, pmt_box.snr_low)
   * - DR-73
     - At 40 % utilization the macros of pmt_box.core, pmt_sb2 and the pmt_sb1 partitions take 80 to 92 % of the floorplan once their 4 um halos are counted, and the macro placer finds no packing. At 25 %, pmt_box.core places but misses setup by 584.7 ps at global routing on the history partial sums, whose macros spread over the die.
     - serious
     - Those blocks are floorplanned at 22 to 25 % utilization (Synthesis and Layout Flow, section 3). Open: the setup miss of pmt_box.core, no packing for pmt_sb1.lanes at 23 %, the memory of pmt_sb2's detailed routing (over 24 GB at 25 %), and a power stripe for the row pieces between macros that pmt_coi's final power-grid check found unconnected.
     - make pnr (pmt_box.core, pmt_sb2, pmt_sb1.lanes, pmt_coi); the misses are known issues
