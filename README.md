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
the IHP SG13G2 kit in `$PDK_ROOT` and the OpenROAD flow in `$FLOW_HOME`. CI runs `.ci/run`, which
installs the packages it needs and then runs:

```
make formal                        # started first, beside the line below
make -j$(nproc) lint test elab
make coverage mutants              # side by side, after make test
```

Every test build carries Verilator line and user coverage, and every run writes its own data file into
`build/coverage/data/`, named after its test. `make coverage` merges the files of the tests of
`make test` and runs first any test that left none, so in CI it adds only the merge and the report.
`COVERAGE=0` on the make command line builds without coverage, which `make mutants` uses. Coverage
makes the top-level testbench about a sixth slower to build (596 against 508 s of CPU for `make top_build`)
and a tenth to a quarter slower to run (124 against 115 s of CPU for `make top_latency`, 128 against
104 s for `make top_throughput`), which costs far less than building and running every test twice.

`make test` runs each test once on its fixed seeds. The top-level reruns at seeds 2 and 3 and the long
soak runs are in `make regress` (below). The test summary gives the wall time of each test, and `.ci/run` ends with the
time of each step.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole design with its checkers |
| `make test` | every unit and top-level test, each self-checking on a fixed seed from random initial state with assertions and coverage on |
| `make regress` | the longer runs that a release adds to `make test`, judged the same way (below) |
| `make elab` | Yosys elaboration, failing on latches, combinational loops, undriven or multiply driven nets and lost triplicated copies |
| `make formal` | every SymbiYosys task in `formal/`, failing on anything but a pass |
| `make formal_deep` | the deep readout proofs (`readout_deep.sby`, `matcher_deep.sby` and `ebuf_queue_deep.sby` in `formal/readout/`), failing on anything but a pass |
| `make coverage` | the line, branch and user coverage that `make test` left, 90% of lines and branches per unit and every cover point hit |
| `make mutants` | the 30 deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each on a copy, against its test |
| `make synth` | full-design synthesis with the stock OpenROAD flow and a timing estimate before placement |
| `make pnr UNIT=<unit>` | layout of one unit through a wrapper in `syn/wrap/`, from one config and SDC |
| `make gls` | the synthesized netlist in Icarus from X through reset |

`make regress`, `make formal_deep`, `make synth`, `make pnr` and `make gls` run outside CI, and a
release runs each of them in full. `make regress` holds these runs, each also run once at seed 1 or with
fewer rounds in `make test`:

| tests | what they add |
| --- | --- |
| `top_<test>_seed2`, `top_<test>_seed3` | each test of `TOP_SEEDED_TESTS` in `dv/mk/top.mk` again at seeds 2 and 3: the register-timing (`top_reg_midrun`, `top_reg_realign`, `top_shadow_stretch`), orbit-change (`top_orbit_end`, `top_order_slip`), PRBS, spy, SEU, phase-restart, ring-error and soak tests |
| `top_soak_long_seed4`, `top_soak_long_seed5` | the soak test with eight rounds instead of three, at seeds 4 and 5 |

A test is listed in `dv/known_issues.txt` when it is allowed to fail, with the reason. That list
applies to `make test` and `make regress` alike.

## Measured results

The figures below were measured on seed 1 with the make target named in each row. The targets are the
specification's.

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| fragments against the model, 100,000 crossings, one accept per 40 crossings, N = 3, half the stubs valid, ready low 10% of cycles | none lost, duplicated, reordered or corrupted | 2,559 of 2,559 exact | `make top_throughput` |
| crossings with `throttle_o` set in that run | under 1% | 0.000% | `make top_throughput` |
| trigger latency, guard and offset 0, from the rx edge of a stub's second word to its frame: latest link, and every other link less its skew; every rx phase, 10 ps steps within 100 ps of each core edge, 20 ps jitter | constant, at most 4 crossings | constant per link; latest link 3.0012 to 3.4972 crossings (75.0 to 87.4 ns), other links 2.9976 to 3.4972 crossings (74.9 to 87.4 ns) | `make top_latency` |
| trigger latency after receiver restarts, 15 links moved in five steps to receive clock phases near the budget's row edge, near the mid-crossing edge and far from both, 20 ps jitter | at most 4 crossings | 0 link steps over; latest link 3.2500 crossings, other links less their skew 2.4996 to 3.5008 crossings (62.5 to 87.5 ns) | `make top_phase_restart` |
| word errors at 1e-3 on four links | every errored word flagged, other links exact | 245 of 245 errored words flagged, other links exact | `make top_word_errors` |
| randomized soak, three rounds of word errors on three links, a lock loss, a slip, a link disabled and enabled, accept bursts of 8 to 64 with the output stalled, credits run out with an event-counter reset and a Resync queued, a truncation limit and a window size change, pattern playback, random backpressure | every accept gives one fragment in order with a correct CRC, contents and counters as the model, readout drained | 340,995 checks passed, 0 failed (295,363 and 291,792 at seeds 2 and 3); eight rounds: 498,004 passed, 0 failed at seed 4 and 567,689 passed, 0 failed at seed 5 | `make top_soak`, `make top_soak_long_seed4`, `make top_soak_long_seed5` |
| top-level tests at seeds 2 and 3 | pass | the register-timing, orbit-change, PRBS, spy, SEU, ring-error, phase-restart and soak tests run at seeds 2 and 3 in `make regress`; the others passed at the last full run, and `top_phase_restart` passes at seeds 2 and 3 with this release's receiver (0 link steps over, other links less their skew 2.4996 to 3.5004 and 2.4992 to 3.5005 crossings) | `make top_<test>_seed2`, `make top_<test>_seed3` |
| readmission after a slip or a misplaced marker | within two orbits of clean data | met, slips by 1, 4 and 5 crossings and a FIFO slip | `make aligner_spec` |
| readmission after a receiver FIFO overflow and underflow, one receive clock 3% fast and another 3% slow until each slips, then back at the core frequency | within two orbits of clean data, every other link exact | 3,580 crossings (1.004 orbits) from the row of each slip, one slip counted on each link; 3,579 to 3,580 crossings at seeds 2 and 3 (4% and 2%); every other link exact in 80,203 frames and 2,096 fragments | `make top_rx_overflow` |
| readout ordering, ownership, nothing lost or duplicated, progress (matcher and event buffer at 2 links) | proved | item framing of the readout (each window delivers its row count of crossing words in order, each followed by exactly the stub words it announces, lowest link first, with the last mark on its final item; no item outside a window, no descriptor while one is open) proved unbounded by k-induction at 4 credits with 2 run entries and at 1 credit with 1, windows up to 2 rows, with free macro reads and 19 auxiliary invariants; event buffer credit and run ownership, descriptor order and items only inside a window proved unbounded at 4 credits and 2 run entries with free macro reads and 26 auxiliary invariants, its progress bounded to depth 30; the trigger matcher's descriptors proved unbounded by k-induction at 4 credits with 2 run entries and at 1 credit with 1, windows up to 2 rows and at most 6 accepts outstanding (each written in accept order, covering only accepts not yet written, with the event counter and restart mark of its first accept and the configured row count), with 18 auxiliary invariants over ghost state of each window slot's first accept and the event buffer replaced by its proved credit and run accounting; descriptor order after the queue, row count and the data of a watched row bounded to depth 18 with 4 and 1 credits; covers to depth 22 with 1 credit and to 14 with 4; event buffer ownership also at 1 credit with 1 run entry; 13 of 13 tasks pass in 847 s with 2 jobs in a clean-clone `.ci/run` | `make formal` |
| the readout proofs deeper, with every window drained | proved | bounded to depth 21 with 4 credits and upsets, 23 with 4 credits and no upsets, 22 with 1 credit, and 33 with 4 credits, one-row empty windows, the builder always ready and no commands, stale rows or upsets; a steered cover writes a run at step 19 and drains all four windows at step 32; four windows waiting (step 12), a reset or Resync with events queued (step 5) and the drain of every window with 1 credit (step 17) are covered in `make formal`. The depth-21 task with upsets has not been run together with the other four. Every descriptor leaves the event buffer's queue as it was written, in write order and without an error, whatever single upset each macro read takes, proved unbounded at 4 credits and 2 run entries in 655 s with 1 job (`ebuf_queue_deep.sby`, run alone); the matcher's descriptor proof with up to 14 accepts outstanding at 4 credits and 2 run entries in 496 s with 1 job (`matcher_deep.sby`, run alone); the whole target has not been run in one go | `make formal_deep` |
| the same properties as concurrent SVA in Verilator, 32 random runs | pass, every cover hit | pass, 18 of 18 reach conditions hit | `make formal_readout_sim` |
| line / branch coverage, each source point once | 90% per unit | every unit at or above 96.3% of lines and branches (the aligner's branches the lowest), 50 of 50 cover points hit (coverage data of every seed-1 test of a clean-clone `.ci/run`) | `make coverage` |
| mutants, 30 deliberate one-line faults | every mutant killed, at most two waived | 29 killed, 1 waived (m27), no survivor, in a clean-clone `.ci/run` | `make mutants` |
| synthesis of the full design | none set | 349,992 cells (184,543 after the resizer's buffering), 11.25 mm2 with the SRAM macros, 53 macros, all 346 triplicated registers keep three copies | `make synth` |
| timing of the synthesized netlist before placement, ideal clocks, no wires | no negative slack | setup +4.30 / +6.94 ns, hold -0.62 / -0.22 ns (slow / fast); the worst hold path ends on an SRAM macro input, and hold is repaired only after clock-tree synthesis | `make synth` |
| netlist started from X in Icarus, 60 cycles of reset, 3,000 cycles of traffic | every output 0 from the first core edge with `rst_core_ni` low, every control output known after reset | 6 of 6 checks pass, 1,777 trigger frames and stream words equal to the RTL's (netlist synthesized before the receiver's input register was removed) | `make gls_reset` |
| RTL from random state in Verilator, reset pins low from power-up, 40 edges held, then a reset asserted between two edges | every output 0 from the first core edge with `rst_core_ni` low | 384 passed, 0 failed at seeds 1, 2 and 3 | `make reset_edge` |
| `top_smoke` on the netlist (flattened to its cell functions, Verilator, random initial state) | pass | 55,177 passed, 0 failed | `make gls_smoke` |

Unit layouts, stock OpenROAD flow to a routed layout with extracted parasitics, 80 MHz, 4 ns maximum and
1 ns minimum delay on every port (`make pnr UNIT=<unit>`). The target is no negative slack, every net
routed and no DRC violation.

| unit | RTL | standard cells | setup slow / fast | hold slow / fast | unrouted nets | router DRC |
| --- | --- | --- | --- | --- | --- | --- |
| latency_buffer (11 macros) | this release | 17,369 | +0.30 / +5.22 ns | +0.45 / +0.10 ns | 0 | 0 |
| event_buffer (15 macros) | before the port field renames | 25,373 | +0.44 / +2.85 ns | +0.47 / +0.09 ns | 0 | 0 |
| control (slow control and monitor) | before one configuration bit was removed | 20,018 | +3.18 / +6.34 ns | +0.49 / +0.20 ns | 0 | 0 |
| link_rx, one instance | this release | 4,460 | +3.54 / +4.12 ns | +0.43 / +0.19 ns | 0 | 0 |
| trigger_matcher | this release | 17,394 | +2.68 / +3.79 ns | +0.46 / +0.19 ns | 0 | 0 |
| selector | this release | 7,441 | +1.15 / +5.70 ns | +0.51 / +0.21 ns | 0 | 0 |
| fast_cmd | this release | 1,232 | +3.26 / +4.02 ns | +0.73 / +0.30 ns | 0 | 0 |
| event_builder | before the port field renames | 4,177 | +1.47 / +3.98 ns | +0.46 / +0.19 ns | 0 | 0 |
| aligner, reduced to 4 of 16 links (4 macros) | before the searching-branch change | 19,486 | +0.16 / +2.82 ns | +0.05 / +0.06 ns | 0 | 0 |

The full top (about 184,000 cells after buffering, 53 SRAM macros) is past the 40,000-cell limit and is
laid out unit by unit, from one config (`syn/config.mk`) and SDC (`syn/constraint.sdc`). The aligner
(about 96,000 cells with 16 links) is laid out at a reduced size: the same RTL with its `Links` parameter
at 4 (`syn/wrap/sey_aligner_wrap.sv`), so every per-link path is there and the trees across links are
narrower. No antenna violation remained in any row. The latency buffer, event buffer and aligner place
their macros by hand (`syn/macro_place.tcl`) in pairs of rows whose pin edges face a shared channel.

The RTL column says whether a layout was made from this release's RTL. The older layouts differ from it
only as follows: field names in the event builder and the event buffer ports, one unused configuration
bit removed from the control unit, and in the aligner one line of the searching branch (an out-of-range
link stays out of range). The latency buffer and fast-command rows were recorded before the unread
clear-latched pulse left the configuration, so their wrappers may have had one more, unconnected input.
Since these layouts were made, the wrappers take their unread timing and aligned-row fields from shared
modules (`syn/wrap/sey_timing_unpack.sv`, `syn/wrap/sey_aligned_unpack.sv`), which tie them to the
same constants as before. The pattern unit is not in the table (known issues).

## Known issues

Tests allowed to fail are listed in `dv/known_issues.txt` with their reasons. This is not release 1.0:
the pattern unit's layout does not meet the target.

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
- Layout covers the units in the table above. The pattern unit (ten pattern macros and the spy macro)
  misses the target after three attempts. With automatic macro placement 252 macro pins lay off the
  routing grid, and the first detailed-routing pass left 22,338 violations. A hand floorplan with ports on
  the sides did not converge in global routing (overflow 420 to 835). The third floorplan, with the outer
  macro rows facing channels on the core edge, 100 um side margins and ports on all four edges, routes
  globally with 0 overflow, and its estimate at global route has setup +0.04 ns and hold +0.16 ns.
  Detailed routing was stopped in its fifth pass with 1,997 violations left (22,386, 11,316, 10,267 and
  2,464 after the first four), mostly Metal2 shorts and spacing under the top edge, where the pin placer
  put 1,585 of the 2,623 ports above a strip of port buffers. Its global-route stage and the ones after it
  were resumed from the clock-tree result after a change of `syn/macro_nets.tcl`, which keeps nets on
  macro pins out of the repair after global routing because OpenROAD aborts on them (GRT-0183). It left 44
  load and 161 slew violations on macro outputs that detour around a macro row. That layout is of the
  pattern unit before its PRBS checkers took the pair in the aligner's cycle, which made the PRBS error,
  lock-loss and lock outputs combinational from the link words (an XOR and OR tree in the unit), so no
  layout has timed those paths. The best figure remains the layout before the PRBS checkers and the spy,
  with 48 router DRC violations at one mirrored macro corner.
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
- The reference model does not predict the crossing in which a receiver FIFO slips. In
  `top_rx_overflow` the slipping link is the best of every row, and the model takes the slip from the
  first frame without it. That crossing is checked only against the FIFO growth it implies, 2 to 9
  entries gained for an overflow and up to 3 lost for an underflow. The model's readmission window
  closes 6 crossings after two orbits from the row of the slip, which is stricter than two orbits of
  clean data.
- The SEU campaign finds where each word sits in a memory by searching the contents, because the
  specification does not give the word layout of each memory. A descriptor upset is skipped when the
  descriptor cannot be picked out, which happened 3 times over seeds 1 to 3.
- The spy test compares whole captures through `SPY_ADDR` and `SPY_DATA` over I2C, status and stub of
  all 64 words against the model, because the specification does not give the spy memory's word
  layout either. One such read takes about 265,000 crossings (6.6 ms of I2C at 1 MHz), so each run reads
  at most two of its five captures in full and a few words around the trigger of the others. Seed 1 reads
  the accept (pre-trigger 32) and error (pre-trigger 0) captures in full, seed 2 the command
  (pre-trigger 1) and out-of-sync (pre-trigger 32) captures, and seed 3 the BC0 capture (pre-trigger
  63). The plusarg `+spy_read_all` reads all five in one run (`make top_spy TOP_ARGS_spy=+spy_read_all`),
  which at seed 1 passed 1,461,013 checks with 0 failures in 882 s of CPU.
- A row that the event buffer reads ahead waits on the ring macro's output across write cycles, for as
  long as the ring stays idle. This relies on a write without read enable leaving the macro output
  unchanged. The PDK's behavioural model of the macro and the testbench models both hold the output on
  such a write and on a cycle without access, and the datasheet's timing diagram changes the output only
  on a read or a write-through, but the datasheet does not state the hold in words. An upset of a ring
  row after it was read ahead is neither seen nor counted, and no test reaches that case.
- A ring double error that pushes a word past the truncation limit is checked in the model's own test
  only, and a run whose count fills is tested by forcing the count near its limit. Only single-bit upsets of the row ring's held code word are tested.
- The specification ties the return of a credit or run entry to no event at the pins. The model takes
  each return to lie between the crossing in which the first word of its fragment appears on the
  output and the one in which its last word is taken, widened by four crossings on either side, and
  allows both outcomes of an accept only while such a span leaves a credit or run entry undecided.
  Every other accept is predicted as a window, a new run or an event of the open run, with its event
  counter. In the eight-round soak runs 4,114 of 4,584 accepts had one outcome allowed at seed 4 and
  6,250 of 6,631 at seed 5, with 347 and 174 lost events joining a run while a credit was free and 0
  and 36 carrying a run's count past a reset that found no run entry free (`make top_soak_long_seed4`,
  `make top_soak_long_seed5`). A run that reaches 16,777,215 events is not modelled.
- The latency-buffer checker compares sampled rows by an 8-bit tag per link and skips words that a double
  error made errored. The fast-command checker stops checking the crossing counter after a lost crossing
  until the next crossing-counter reset.
- The trigger matcher keeps one window slot more than it can use (at most K + N - 1 are in use), so one
  triplicated slot is unused area.
