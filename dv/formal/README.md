# Formal proofs

## 1. Design

Each proof is one SymbiYosys run on a small harness module that instantiates the unit under proof and drives every input freely. Yosys reads the sources through `read_slang`, so every property in a harness is a clocked `assert property` of one expression or an immediate assertion. A harness starts the solver from reset and adds only the assumptions listed in section 3. Where a property needs history, the harness keeps it in a few registers (a watched word and the count of words ahead of it, or a count of grants taken by others).

Every formal property has a concurrent twin in the bound checker of the same unit, which the unit tests run in Verilator. The twins use the same counters, with the free choices of the harness replaced by a rule (watch the next word, walk the flip positions).

`make formal` runs every proof named in `dv/formal/proofs.mk` and prints one line per proof with its name, engine, result and reach. A proof that fails, errors, times out (2,400 s by default, `FORMAL_TIMEOUT`) or is undecided fails the target, unless it is named in `KNOWN_ISSUES` with its reason.

## 2. Proofs

The proofs below are run by `make formal`. "Induction" marks an unbounded proof (abc pdr); a bounded proof gives its depth in solver steps.

| Proof | Unit | Size | Engine | Reach | Properties |
|-------|------|------|--------|-------|------------|
| secded.data13, .data32, .data64 | pmt_secded_enc, pmt_secded_dec | DATA_W 13, 32, 64 | abc pdr | induction | `clean_exact`, `single_fixed`, `double_flagged` |
| sync_fifo.depth2, .depth3 | pmt_sync_fifo | WIDTH 2, DEPTH 2 and 3 | abc pdr | induction | `count_in_range`, `watched_held`, `watched_in_order` |
| rr_arb | pmt_rr_arb | N 3 | abc pdr | induction | `grant_one_hot`, `grant_requested`, `grant_when_requested`, `served_in_turn` |
| dma | pmt_dma | default | abc pdr | induction | `record_always_ready`, `credits_match_room`, `credited_record_taken` |
| mem_read_port | pmt_mem_read_port (window ID) | package size | abc pdr | induction | `outstanding_limit`, with `count_matches_port` as its strengthening |
| rob_owner | pmt_rob_owner | reduced (68 buffers) | abc pdr | induction | `offered_in_range`, `taken_once` |
| async_fifo.unbounded | pmt_async_fifo | WIDTH 3, DEPTH_LOG2 1 | abc pdr on the joined properties (orpos) | induction | `write_blocked_in_reset`, `read_blocked_in_reset`, `read_written`, `read_in_order`, `read_not_repeated` |

The source of the dma harness keeps the credit count of pmt_coi and sends records freely, with or without a credit, as pmt_coi does when its queues are short or its wait has ended. `credits_match_room` states that the count equals the free places of the record FIFO less the credits on their way back, so it never exceeds the room, and `credited_record_taken` that a record sent with a credit is never dropped at the input.

The flip positions of the SECDED proof are free and distinct, and the data word is free. DEPTH 3 is included for the FIFO because the pointer wrap differs from a power of two. The read port is proved at the package size because `MAX_OUTSTANDING` and the queue depth are package constants. Each of the two read IDs is limited to 16 bursts, which bounds the total at 32.

The async FIFO proof does not use the multiclock option of SymbiYosys. After `dffunmap`, its script maps every flop of the harness and the FIFO to a flop of the solver clock whose enable is the flop's clock input (`clock_enable_map.v`), and it stops if a clocked flop or a latch is left. A domain takes one edge in each solver step in which its clock input is high, alone or together with the other domain. Every order of edges that two free clocks can produce is therefore a sequence of such steps, and the properties, which are checked in every step, see the same states and inputs as under the multiclock option. The model has 70 flops, against 138 under that option. ABC's `orpos` joins the five properties into one output, so that one pdr run proves them together. A counterexample is replayed by smtbmc, which names each property that fails, as for every other proof.

The async FIFO is proved at DEPTH_LOG2 1, because the reset handshake does not depend on the depth and the proof at DEPTH_LOG2 2 was still open after 15 minutes. Its harness writes a tag into every word, the count of words written before it, which never resets. Ages count the words written since an event and saturate, so that the proof needs no wide counters. The properties are the following.

| Property | Rule |
|----------|------|
| `write_blocked_in_reset`, `read_blocked_in_reset` | No side offers a transfer while it is in reset or in the handshake. |
| `read_written` | A word offered to the read side was written, after the last read reset and after the last write reset that the read side has been through. |
| `read_in_order` | Since the read side last held, every word read is the next tag after the one before. |
| `read_not_repeated` | Every word read was written after the last word read. |

A write reset binds the read side only once the write side runs again. Until the read side has seen the request, it may still read, in order, words that were written before that reset, and the handshake then discards the rest.

## 3. Assumptions

The harnesses assume the following about their free inputs.

| Proof | Assumption |
|-------|------------|
| every proof | Reset is asserted in the first cycle. |
| secded | The two flip positions lie inside the code word and differ. |
| rob_owner | A take comes only with an offered candidate. No queue entry is lost in both copies, because the repair that follows releases buffers named only inside the owner. |
| async_fifo | Both resets are asserted until each clock has ticked four times. The two clocks are otherwise free, so either may tick or not in any solver step, and both resets are free in every step. Every synchronizer is the stand-in `pmt_sync_bit_skew.sv`, whose first flop of each bit may keep its old value for one edge after its input changed, but never on two edges in a row, so each bit of a group arrives two or three edges after its change, independently of the others. |

## 4. Checker twins

Each property above has its concurrent twin in the bound checker that is listed below.

| Properties | Checker |
|------------|---------|
| SECDED outcomes, on every written word with walking flips | pmt_secded_checker, bound into pmt_ecc_ram |
| FIFO count and watched word | pmt_sync_fifo_checker |
| Grant rules and fairness | pmt_rr_arb_checker |
| Record input always ready, one credit back per record taken | pmt_dma_checker (`ready_outside_reset`, `credit_once_per_record`) |
| Outstanding reads per ID | pmt_mem_checker (`tile_outstanding_limit`, `window_outstanding_limit`) |
| Reset blocking, words read written since the last resets, order, no repeat | pmt_async_fifo_checker (`read_written`, `read_in_order`, `read_not_repeated`) |
| Buffer offered in range and taken only when not held | pmt_rob_owner_checker, which also follows the repair of lost entries |

The reorder checker also asserts that a buffer left free for three cycles with no take is offered (`free_offered`). Its proof (abc pdr) did not finish within 240 s when it was tried, and k-induction to depth 8 was undecided, so it runs in simulation only.

## 5. Run time

The async FIFO proof is the longest of the set. Its CPU times, measured with `/usr/bin/time` on a machine shared with other jobs, are given in the next table. The row for the multiclock option runs the same harness and properties with SymbiYosys's own clock handling, for comparison.

| Target | Model | Engine | CPU time | Commit |
|--------|-------|--------|----------|--------|
| `make formal-async_fifo.unbounded` | clock enables, 70 flops | abc orpos, pdr | 53 s (50 to 73 s in four runs) | 0e97745 |
| `make formal-async_fifo.unbounded` | multiclock option, 138 flops | abc pdr after scorr, dc2, dretime | 824 s | 0e9fefb |
| `make formal-async_fifo.bounded` | clock enables, 70 flops | abc bmc3, depth 20 | 47 s | 0e97745 |

k-induction (smtbmc) cannot replace pdr here. A step in which neither clock ticks repeats the state, so a counterexample to induction at depth one extends to every depth. The bounded task is a quick check after a change. It is not run by `make formal`, because 20 steps cover only about one handshake at a clock ratio of one.
