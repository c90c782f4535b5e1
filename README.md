# Seychelles-ROC

Seychelles-ROC is a radiation-tolerant trigger and readout concentrator for the on-chamber electronics
of a muon detector. It receives 16 links of 16-bit words at twice the crossing rate, each on its own
recovered clock, pairs them into 32-bit stubs, aligns the links from their BC0 markers, sends the best
four stubs of every crossing to the trigger at fixed latency and keeps 1,024 crossings in a latency
buffer. Each L1 accept becomes one zero-suppressed fragment with a CRC-32 on a 32-bit AXI4-Stream output.
Fast commands, I2C slow control and a monitor complete the block. The flow is OpenROAD on IHP SG13G2 with
an 80 MHz core clock and an 80 MHz receive clock per link.

```
 rx links x16 --> link receiver x16 --+--> aligner (delay lines, output mux) --+--> best-stub selector --> trigger frame
 (own clocks)     (status, pairing,   |        ^ pattern words                 |
                   async FIFO)        |        |                               +--> latency buffer --> trigger matcher
                                      +--> pattern unit (PRBS checkers, <-rows-+                              |
                                           pattern memories, spy)                                             |
 fast commands --> decoder and timing (flywheel, crossing and event counters) ------------------------------->|
                                                                                                              v
 I2C --> slow control (TMR registers, indirect access)                    event buffers (ring, 2 x descriptors)
 monitor --> alarms, irq_o                                                                     |
                                                                                               v
                                                                   event builder (CRC-32) --> AXI4-Stream, throttle_o
```

The specification is [doc/interface.rst](doc/interface.rst). The review record is
[doc/design_review.rst](doc/design_review.rst). Software sees the register map in
[sw/sey_roc_regs.h](sw/sey_roc_regs.h).

## Features

- 16 link receivers, each on its own recovered clock: status decode (loss of signal, idle, carrier
  extend, error propagation), free-running word pairing that a single bad order marker cannot move, an
  8-entry asynchronous FIFO with parity and a flush handshake, a read point chosen per link at FIFO start
  from eight pointer samples, or up to 32 for a link last seen near the row edge, so that a late synchronizer sample neither slips nor restarts the link and a
  restart with unchanged receive clock phase returns to the same rows, PRBS mode that holds the word
  phase, latched statuses and saturating counters.
- Aligner with a 256 x 41 SECDED delay line per link: realign-all from BC0 markers with the reference
  taken from the 64-crossing span that holds the most links, a programmable guard of 0 to 3 crossings
  (reset value 0), a 5-bit global offset, per-word checks, out-of-sync detection (slip, misplaced marker,
  consecutive errors, errors within a 64-crossing block) flagged in the row, masking and readmission of
  one link without touching the others, out-of-range reporting and counting, PRBS links masked, and the
  pattern multiplexer in its output stage.
- Pattern unit: a 256-word SECDED pattern memory per link played on command or test pulse into the
  aligner's output register, a self-synchronizing 32-bit parallel PRBS-31 checker per link with lock,
  errored-pair and lock-loss counters, and a 64-word SECDED spy of one link's aligned words with five
  trigger sources and a pre-trigger depth of 0 to 63 rows.
- Best-stub selector: top four stubs by quality, ties to the lower link, one cycle plus the output register.
- 1,024-crossing SECDED latency buffer with shadowed depth and stale-row marking after a core reset or an
  aligned-stream discontinuity.
- Trigger matcher with up to eight overlapping windows of 1 to 8 crossings, rows written once into a
  512-row ring, 60 window credits and 4 run entries for accepts that find no credit.
- Event buffer with zero suppression on the read side, a descriptor queue kept in two SECDED copies, and
  `throttle_o` with programmable hysteresis.
- Event builder: header, crossing words, stub words, trailer with word count and CRC-32 (zlib byte order),
  truncation at a programmable limit, an expected-event-counter check, AXI4-Stream with backpressure.
- Fast-command decoder: extended Hamming (8,4) with single-error correction, triplicated crossing-phase
  flywheel that re-phases by stretching a crossing, crossing and event counters, shadow-register apply.
- I2C target (standard, fast and fast-mode-plus, oversampled in the core clock), triplicated register file
  with background correction, indirect access to the pattern memories, the spy memory and every counter.
- Monitor with 34 event counters, an 18-bit sticky alarm register and `irq_o`.
- Reset synchronizers that assert at once and release on the clock, so every output is 0 from the first
  core edge with `rst_core_ni` low.
- Every state machine and all control state triplicated through one voted register primitive, and a
  voted copy of the crossing strobe for every unit and link receiver.

## Build and test

The tools are Verilator 5.052, slang, Yosys with read_slang, SymbiYosys with bitwuzla and Verible, with
the IHP SG13G2 kit in `$PDK_ROOT` and the OpenROAD flow in `$FLOW_HOME`. The test command, which CI runs
through `.ci/run`, is:

```
make -j$(nproc) lint test elab
make formal coverage mutants
```

`.ci/run` runs the second line's three targets side by side. From a clean clone with an empty HOME on
this 8-core machine, with three unit layouts and other simulations running beside it, the whole run took
105 minutes: 66 for the first line and 39 for the sign-off targets, `make coverage` the longest. That run
came before the two long soak runs joined `make test`.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole design with its checkers |
| `make test` | every unit and top-level test, each self-checking on a fixed seed from random initial state with assertions on |
| `make elab` | Yosys elaboration, failing on latches, combinational loops, undriven or multiply driven nets and lost triplicated copies |
| `make formal` | every SymbiYosys task in `formal/`, failing on anything but a pass |
| `make formal_deep` | the deep readout proofs (`readout_deep.sby`, `matcher_deep.sby` and `ebuf_queue_deep.sby` in `formal/readout/`), failing on anything but a pass |
| `make coverage` | every registered test again with line, branch and user coverage, 90% per unit |
| `make mutants` | the 30 deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each on a copy, against its test |
| `make synth` | full-design synthesis with the stock OpenROAD flow and a timing estimate before placement |
| `make pnr UNIT=<unit>` | layout of one unit through a wrapper in `syn/wrap/`, from one config and SDC |
| `make gls` | the synthesized netlist in Icarus from X through reset |

`make formal_deep`, `make synth`, `make pnr` and `make gls` run outside CI. A test is listed in `dv/known_issues.txt` when it
is allowed to fail, with the reason.

## Measured results

The figures below were measured on seed 1 with the make target named in each row. The targets are the
specification's.

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| fragments against the model, 100,000 crossings, one accept per 40 crossings, N = 3, half the stubs valid, ready low 10% of cycles | none lost, duplicated, reordered or corrupted | 2,559 of 2,559 exact | `make top_throughput` |
| crossings with `throttle_o` set in that run | under 1% | 0.000% | `make top_throughput` |
| trigger latency, guard and offset 0, from the rx edge of a stub's second word to its frame: latest link, and every other link less its skew; every rx phase, 10 ps steps within 100 ps of each core edge, 20 ps jitter | constant, at most 4 crossings | constant per link; latest link 3.0012 to 3.4972 crossings (75.0 to 87.4 ns), other links 2.9996 to 3.9992 crossings (75.0 to 100.0 ns) | `make top_latency` |
| word errors at 1e-3 on four links | every errored word flagged, other links exact | 245 of 245 errored words flagged, other links exact | `make top_word_errors` |
| randomized soak, three rounds of word errors on three links, a lock loss, a slip, a link disabled and enabled, accept bursts of 8 to 64 with the output stalled, credits run out with an event-counter reset and a Resync queued, a truncation limit and a window size change, pattern playback, random backpressure | every accept gives one fragment in order with a correct CRC, contents and counters as the model, readout drained | 340,995 checks passed, 0 failed (295,363 and 291,792 at seeds 2 and 3) | `make top_soak` |
| top-level tests at seeds 2 and 3 | pass | the register-timing, orbit-change, PRBS, spy, SEU, ring-error, phase-restart and soak tests run at seeds 2 and 3 in `make test`; all pass except `top_phase_restart` (known issues) | `make top_<test>_seed2`, `make top_<test>_seed3` |
| readmission after a slip or a misplaced marker | within two orbits of clean data | met, slips by 1, 4 and 5 crossings and a FIFO slip | `make aligner_spec` |
| readout ordering, ownership, nothing lost or duplicated, progress (matcher and event buffer at 2 links) | proved | item framing of the readout (each window delivers its row count of crossing words in order, each followed by exactly the stub words it announces, lowest link first, with the last mark on its final item; no item outside a window, no descriptor while one is open) proved unbounded by k-induction at 4 credits with 2 run entries and at 1 credit with 1, windows up to 2 rows, with free macro reads and 19 auxiliary invariants; event buffer credit and run ownership, descriptor order and items only inside a window proved unbounded at 4 credits and 2 run entries with free macro reads and 26 auxiliary invariants, its progress bounded to depth 30; the trigger matcher's descriptors proved unbounded by k-induction at 4 credits with 2 run entries and at 1 credit with 1, windows up to 2 rows and at most 6 accepts outstanding (each written in accept order, covering only accepts not yet written, with the event counter and restart mark of its first accept and the configured row count), with 18 auxiliary invariants over ghost state of each window slot's first accept and the event buffer replaced by its proved credit and run accounting; descriptor order after the queue, row count and the data of a watched row bounded to depth 18 with 4 and 1 credits; covers to depth 22 with 1 credit and to 14 with 4; event buffer ownership also at 1 credit with 1 run entry; 13 of 13 tasks pass in 847 s with 2 jobs in a clean-clone `.ci/run` | `make formal` |
| the readout proofs deeper, with every window drained | proved | bounded to depth 21 with 4 credits and upsets, 23 with 4 credits and no upsets, 22 with 1 credit, and 33 with 4 credits, one-row empty windows, the builder always ready and no commands, stale rows or upsets; a steered cover writes a run at step 19 and drains all four windows at step 32; four windows waiting (step 12), a reset or Resync with events queued (step 5) and the drain of every window with 1 credit (step 17) are covered in `make formal`. The depth-21 task with upsets has not been run together with the other four. Every descriptor leaves the event buffer's queue as it was written, in write order and without an error, whatever single upset each macro read takes, proved unbounded at 4 credits and 2 run entries in 655 s with 1 job (`ebuf_queue_deep.sby`, run alone); the matcher's descriptor proof with up to 14 accepts outstanding at 4 credits and 2 run entries in 496 s with 1 job (`matcher_deep.sby`, run alone); the whole target has not been run in one go | `make formal_deep` |
| the same properties as concurrent SVA in Verilator, 32 random runs | pass, every cover hit | pass, 18 of 18 reach conditions hit | `make formal_readout_sim` |
| line / branch coverage, each source point once | 90% per unit | every unit at or above 96.3% of lines and branches (the aligner's branches the lowest), 50 of 50 cover points hit (coverage data of every seed-1 test of a clean-clone `.ci/run`) | `make coverage` |
| mutants, 30 deliberate one-line faults | every mutant killed, at most two waived | 29 killed, 1 waived (m27), no survivor, in a clean-clone `.ci/run` | `make mutants` |
| synthesis of the full design | none set | 349,992 cells (184,543 after the resizer's buffering), 11.25 mm2 with the SRAM macros, 53 macros, all 346 triplicated registers keep three copies | `make synth` |
| timing of the synthesized netlist before placement, ideal clocks, no wires | no negative slack | setup +4.30 / +6.94 ns, hold -0.62 / -0.22 ns (slow / fast); the worst hold path ends on an SRAM macro input, and hold is repaired only after clock-tree synthesis | `make synth` |
| netlist started from X in Icarus, 60 cycles of reset, 3,000 cycles of traffic | every output 0 from the first core edge with `rst_core_ni` low, every control output known after reset | 6 of 6 checks pass, 1,777 trigger frames and stream words equal to the RTL's (this release's netlist) | `make gls_reset` |
| RTL from random state in Verilator, reset pins low from power-up, 40 edges held, then a reset asserted between two edges | every output 0 from the first core edge with `rst_core_ni` low | 384 passed, 0 failed at seeds 1, 2 and 3 | `make reset_edge` |
| `top_smoke` on the netlist (flattened to its cell functions, Verilator, random initial state) | pass | 55,177 passed, 0 failed | `make gls_smoke` |

Unit layouts, stock OpenROAD flow to a routed layout with extracted parasitics, 80 MHz, 4 ns maximum and
1 ns minimum delay on every port (`make pnr UNIT=<unit>`). The target is no negative slack, every net
routed and no DRC violation.

| unit | standard cells | setup slow / fast | hold slow / fast | unrouted nets | router DRC |
| --- | --- | --- | --- | --- | --- |
| latency_buffer (11 macros) | 17,369 | +0.30 / +5.22 ns | +0.45 / +0.10 ns | 0 | 0 |
| event_buffer (15 macros) | 25,373 | +0.44 / +2.85 ns | +0.47 / +0.09 ns | 0 | 0 |
| control (slow control and monitor) | 20,018 | +3.18 / +6.34 ns | +0.49 / +0.20 ns | 0 | 0 |
| link_rx, one instance | 4,449 | +3.66 / +4.17 ns | +0.47 / +0.19 ns | 0 | 0 |
| trigger_matcher | 17,394 | +2.68 / +3.79 ns | +0.46 / +0.19 ns | 0 | 0 |
| selector | 7,441 | +1.15 / +5.70 ns | +0.51 / +0.21 ns | 0 | 0 |
| fast_cmd | 1,232 | +3.26 / +4.02 ns | +0.73 / +0.30 ns | 0 | 0 |
| event_builder | 4,177 | +1.47 / +3.98 ns | +0.46 / +0.19 ns | 0 | 0 |
| aligner, reduced to 4 of 16 links (4 macros) | 19,486 | +0.16 / +2.82 ns | +0.05 / +0.06 ns | 0 | 0 |
| pattern, reduced to 4 of 16 links (4 macros) | not routed yet (known issues) | | | | |

The full top (about 184,000 cells after buffering, 53 SRAM macros) is past the 40,000-cell limit and is
laid out unit by unit, from one config (`syn/config.mk`) and SDC (`syn/constraint.sdc`). The aligner
(about 96,000 cells with 16 links) and the pattern unit are laid out at a reduced size: the same RTL with
its `Links` parameter at 4 (`syn/wrap/sey_aligner_wrap.sv`, `syn/wrap/sey_pattern_wrap.sv`), so every
per-link path is there and the trees across links are narrower. The wrapper ties the inputs of the other
links, and the interfaces stay 16 links wide. The pattern unit is reduced for its ports, not its cells.
At 16 links its wrapper has 2,623 ports and eleven macros, and no floorplan left the router room for
the ports beside the macro rows. At 4 links it has 906 ports, three pattern macros (4 x 39 bits in
64-bit macros, so two links' words straddle two macros, as in the full memory) and the spy macro, the
same size as the aligner's reduced layout. No antenna violation remained in any row. The latency buffer,
event buffer, aligner and pattern unit place their macros by hand (`syn/macro_place.tcl`) in pairs of
rows whose pin edges face a shared channel.

Every row is from this release's wrappers and RTL, with these exceptions. The link receiver row is from
the final RTL. The other rows were laid out before the last changes of this release, which touched the
laid-out units only as follows: field names in the event builder and the event buffer ports, one unused
configuration bit removed from the control unit, and in the aligner one line of the searching branch
(an out-of-range link stays out of range). The pattern unit has no routed figures yet (known issues).

## Known issues

Tests allowed to fail are listed in `dv/known_issues.txt` with their reasons. This is not release 1.0:
the pattern unit's layout has not been routed to the end, and the receiver misses the latency bound by up
to the receive clock jitter in one case.

- A receiver start keeps the link's read point only when its pointer samples saw both phases and give
  the early phase of the last choice, and any other start chooses afresh. A kept read point can lie two cycles after an early phase 1, and the
  trigger latency, measured from the nominal receive clock edge, then exceeds the specification's four
  crossings by up to the jitter. `make top_phase_restart` moves 15 links through receive clock phases
  near the row edge, near the mid-crossing edge and far from both, each restarted by loss of signal and an
  rx reset, and fails at seeds 1 to 3 on 5, 5 and 8 link steps over the bound, by at most 0.0008
  crossings (4.0008 crossings, about 20 ps) with 20 ps of jitter.
- A start whose last read point was chosen at the row edge samples on past eight entries, up to 32,
  while every entry shows in one phase, and a start whose samples show a new early phase chooses afresh.
  The words of a link whose receive clock has not moved can still move by a row when all 32 entries show
  in one phase, which stays likely for an edge within a few ps of the jitter limit, or when its last
  choice saw only one phase and its eight entries now all show in the other. No rule on the samples
  removes this, because they cannot tell an unchanged link near the row edge from one that moved to the
  mid-crossing edge. With the guard at 0 the latest link then stays masked and out of range until a
  realign-all. `make link_rx` counts no such move over its six seeds, and forces each case.
- `top_seu_double_copy` checks the specified outcome of two-copy upsets of the link receivers, the
  fast-command decoder and the latency buffer, with the design's assertions held off for 64 crossings
  after each (`D + 64` for the latency buffer). Verilator 5.052 ignores the scope given to `$assertoff`, so
  every assertion of the design is off in those windows, and the model then checks fragment form, CRC,
  count and order, not contents. Two-copy upsets of readout control state (matcher slots, credits, runs,
  queue pointers, ring read state, builder state) and of the per-unit strobe copies can lose, duplicate or
  merge fragments or stop the readout until a core reset, as the specification states, and are left out
  of the test.
- Layout covers the units in the table above, and the pattern unit only up to detailed routing. Its
  4-link floorplan is 1,712 x 707 um with the four macros in two columns facing one channel of 352 um and
  the ports on the sides. Two layouts of it were run with `make pnr UNIT=pattern`, and neither had
  finished detailed routing when this release was written. Both route globally with 0 overflow and
  leave no antenna violation after the repair. In the first, the PRBS error and lock-loss outputs were
  still combinational from the link words, and that path (`rx_word_i` through the prediction XOR and
  the OR tree to `prbs_lock_loss_o`), which the 4 ns input and output delays leave 4.5 ns, limited setup
  to +0.25 ns after clock-tree synthesis and +0.09 ns at global route (slow corner). Its detailed
  routing left 3,980, 1,372, 1,210, 150 and 40 violations after its first five passes and was stuck at
  36 from the twelfth on, every one a Metal3 spacing violation between a port on the right edge and the
  VDD via stacks of the outer power ring, about 1 um inside the die edge. The pin placer put 552 of the
  906 ports on that edge, at the minimum spacing of 0.96 um, and 354 on the left edge, so a taller die
  or a wider pin spacing is the next step. The lock state and the
  two events now leave the unit from registers, and monitor events 32 and 33 are signalled in the
  crossing after the pair (specification, Monitor). The second layout, of this RTL, has setup +2.58 ns
  after clock-tree synthesis and +2.22 ns at global route, limited by the playback row register through
  its SECDED decoder to `inject_row_o`, and slow-corner hold +0.21 ns on a row input to the spy macro.
  - The full 16-link aligner has not been laid out. Its slowest path in the reduced layout runs from a
    lane's state register through its word checks to the link error output, and its hold margin after
    extraction is +0.05 ns.
  - Paths between units are timed only in the synthesis estimate, which has no wires, and its hold
    failures on SRAM macro inputs are repaired only after clock-tree synthesis.
- The gate-level runs used the stock IHP cell models in Icarus and the cells' Liberty functions in
  Verilator, with no timing annotation.
- `make formal` proves the matcher's descriptors with at most 6 accepts outstanding, and
  `make formal_deep` with at most 14 (4 credits, 2 run entries). The order at the builder port is proved
  unbounded only in two parts (the matcher writes in order, the queue delivers what was written), and the
  readout harness checks it end to end to depth 18 only. The data of a watched row is proved to bounded
  depths. With 4 credits the general bounded proofs reach depth 21 (23 without upsets), short of the drain
  of four windows at step 32, which only the steered proof to depth 33 passes (`make formal_deep`).
- The unbounded event buffer proof leaves every macro read free. It holds whatever the memories return, but
  says nothing about the data, which only the readout harness checks. The drain and offer bounds are not
  inductive without a measure of the ring's remaining work, so they stay bounded.
- Mutant m27 (the matcher's stale flag in a crossing without a row strobe) is waived, because the latency
  buffer delivers one row in every crossing. Mutants m02 and m16 left the table when their lines changed,
  and m31 and m32 were drawn in their places. The runner finds every other row's line by its text, many at
  a new line number.
- The reference model follows a realign-all only for links whose delay-line entry it knows from an
  earlier alignment. After a core reset, a re-phase or a receiver restart it waits for the hand-over,
  and the rows between the earliest end of that realign-all and the hand-over are not predicted.
  Readmission after an out-of-sync declaration is still judged within a window of rows. `throttle_o` is
  checked within 11 crossings of the model's prediction, not to the cycle.
- The SEU campaign finds where each word sits in a memory by searching the contents, because the
  specification does not give the word layout of each memory. A descriptor upset is skipped when the
  descriptor cannot be picked out, which happened 3 times over seeds 1 to 3. The spy test reads only two
  or three words of each capture over I2C.
- A row that the event buffer reads ahead waits on the ring macro's output across write cycles, for as
  long as the ring stays idle. This relies on a write without read enable leaving the macro output
  unchanged. The PDK's behavioural model of the macro and the testbench models both hold the output on
  such a write and on a cycle without access, and the datasheet's timing diagram changes the output only
  on a read or a write-through, but the datasheet does not state the hold in words. An upset of a ring
  row after it was read ahead is neither seen nor counted, and no test reaches that case.
- A ring double error that pushes a word past the truncation limit is checked in the model's own test
  only, and a run whose count fills is tested by forcing the count near its limit. No test reaches the
  overflow path of the receiver FIFO. Only single-bit upsets of the row ring's held code word are tested.
- The model allows a lost event only while 60 or more fragments are outstanding, and it does not carry a
  run's event count through a reset that finds no run entry free. The specification allows both (an
  accept joins an open run even after a credit frees, and such a run continues its count through the
  reset). The soak runs of eight rounds at seeds 4 and 5 reach these cases and fail on them
  (`make top_soak_long_seed4`, `make top_soak_long_seed5`, known issues). The three-round runs at seeds 1
  to 3 do not reach them.
- The latency-buffer checker compares sampled rows by an 8-bit tag per link and skips words that a double
  error made errored. The fast-command checker stops checking the crossing counter after a lost crossing
  until the next crossing-counter reset.
- The trigger matcher keeps one window slot more than it can use (at most K + N - 1 are in use), so one
  triplicated slot is unused area.
