# Seychelles-ROC

Seychelles-ROC is a radiation-tolerant trigger and readout concentrator for the on-chamber electronics
of a muon detector. It receives 16 links of 16-bit words at twice the crossing rate, each on its own
recovered clock, pairs them into 32-bit stubs, aligns the links from their BC0 markers, sends the best
four stubs of every crossing to the trigger at fixed latency and keeps 1,024 crossings in a latency
buffer. Each L1 accept becomes one zero-suppressed fragment with a CRC-32, which leaves whole on one of
two 32-bit AXI4-Stream outputs.
Fast commands, I2C slow control and a monitor complete the block. The flow is OpenROAD on IHP SG13G2 with
an 80 MHz core clock and an 80 MHz receive clock per link.

```
 rx links x16 --> link receiver x16 --+--> aligner (delay lines, output mux) --+--> coordinate tables --> best-stub selector --> trigger frame
 (own clocks)     (status, pairing,   |        ^ pattern words                 |
                   async FIFO)        |        |                               +--> latency buffer --> trigger matcher
                                      +--> pattern unit (PRBS checkers, <-rows-+                              |
                                           pattern memories, spy)                                             |
 fast commands --> decoder and timing (flywheel, crossing and event counters) ------------------------------->|
                                                                                                              v
 I2C --> slow control (TMR registers, indirect access)                    event buffers (ring, 2 x descriptors)
 monitor --> alarms, irq_o                                                                     |
                                                                                               v
                                                                   event builder (CRC-32), throttle_o
                                                                                               |
                                                                                               v
                                                  output share (2 x 512-word FIFO) --> AXI4-Stream x2
```

The specification is [doc/interface.rst](doc/interface.rst). The review record is
[doc/design_review.rst](doc/design_review.rst). Software sees the register map, the coordinate table
registers included, in [sw/sey_roc_regs.h](sw/sey_roc_regs.h).

This is release 1.0 with two of the later features added: coordinate conversion and a second readout
output with event-level load sharing. None of the known issues below is a data corruption, a hang or a
missing feature.

## Features

- 16 link receivers, each on its own recovered clock: status decode and word pairing from the pins with
  the second word of a stub written at the edge that samples it, free-running word pairing that a single
  bad order marker cannot move, an 8-entry asynchronous FIFO with parity and a flush handshake, a read
  point chosen per link at FIFO start from several pointer samples so that a late synchronizer sample
  neither slips nor restarts the link, PRBS mode that holds the word phase, latched statuses and
  saturating counters.
- Aligner with a 256 x 41 SECDED delay line per link: realign-all from BC0 markers, a programmable guard
  of 0 to 3 crossings, a 5-bit global offset, per-word checks, out-of-sync detection flagged in the row,
  masking and readmission of one link without touching the others, out-of-range reporting, and the
  pattern multiplexer in its output stage. An arrival is confirmed only when its BC0 marker enters again
  in the same crossing an orbit later, so a single corrupted or lost marker never sets a delay, a
  reference or an out-of-range verdict. An aligned link whose search confirms an arrival with another
  delay goes out of sync in that crossing and is readmitted in the next, so a slip comes back within two
  orbits. Isolated word errors end no search and do not hold a realign-all back, and a Resync restarts
  only links that are out of range.
- Pattern unit: a 256-word SECDED pattern memory per link played on command or test pulse, a
  self-synchronizing 32-bit parallel PRBS-31 checker per link with lock, errored-pair and lock-loss
  counters, and a 64-word SECDED spy of one link's aligned words with five trigger sources and a
  pre-trigger depth of 0 to 63 rows.
- Best-stub selector: top four stubs by quality, ties to the lower link, one cycle plus the output register.
- Coordinate conversion: a 256-entry table of 12-bit global angles per link, each in its own 256 x 32
  SECDED macro, replaces the 8-bit position of an enabled link's stub in its trigger slot with no added
  latency, and stub bit 31 of every slot gives its format. A scrubber over the enabled tables writes back
  single errors, replaces an uncorrectable entry with the reserved angle and latches the first one in
  `COORD_STATUS`.
- 1,024-crossing SECDED latency buffer with shadowed depth and stale-row marking.
- Trigger matcher with up to eight overlapping windows of 1 to 8 crossings, rows written once into a
  512-row ring, 60 window credits and 4 run entries for accepts that find no credit.
- Event buffer with zero suppression on the read side, a descriptor queue kept in two SECDED copies, and
  `throttle_o` with programmable hysteresis.
- Event builder: header, crossing words, stub words, trailer with word count and CRC-32 (zlib byte order),
  truncation at a programmable limit, an expected-event-counter check, and a 2-bit count of
  event-counter restarts in the header and trailer flags.
- Output sharing over two AXI4-Stream outputs: each fragment is given at its first word to the enabled
  output that holds fewer words, has room for the largest fragment and holds fewer than 16 window
  credits and no run entry, a tie going to the output not chosen last. Each output has a 512-word FIFO in
  two two-port macros, with SECDED on the data and the last flag and return kind as one of four code
  words at distance 6. Credits and run entries return when a fragment's last word is accepted at its
  port. A disabled output still sends what it holds, and a flush of a disabled output drops its
  fragments and returns their credits. Each output has its own level, credit, fragment and
  dropped-fragment status, and the DAQ merges the two streams in event order from the restart count and
  the event counter.
- Fast-command decoder: extended Hamming (8,4) with single-error correction, triplicated crossing-phase
  flywheel that re-phases by stretching a crossing, crossing and event counters, shadow-register apply.
- I2C target (standard, fast and fast-mode-plus, oversampled in the core clock), triplicated register file
  with background correction, indirect access to the pattern memories, the coordinate tables, the spy
  memory and every counter.
- Monitor with 40 event counters, an 18-bit sticky alarm register and `irq_o`.
- Every state machine and all control state triplicated through one voted register primitive (385
  registers of 3,951 bits in `make elab`), a voted copy of the crossing strobe for every unit and link
  receiver, and reset synchronizers that assert at once, so every output is 0 from the first core edge
  with `rst_core_ni` low.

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
`build/coverage/data/`, so `make coverage` only merges what `make test` left and judges it. A
clean-clone `.ci/run` with an empty HOME passed in 46 minutes (2,764 s) on this 8-core machine while
`make regress` went on beside it: 36 minutes for lint, test and elab with `make formal` beside
them (17 minutes), then 10 minutes for mutants and 8 s for coverage. `make test` starts both testbench builds
first, then the unit tests, then the longest top-level runs. Each top-level testbench compiles in about a
minute, because the tests are dispatched from one process per group in `dv/top/tb_top.sv`. With every test
in one process, Verilator made it one function that took the C++ compiler about 15 minutes.

| target | what it runs |
| --- | --- |
| `make lint` | Verilator `-Wall` and slang on the whole design with its checkers, and slang on every layout wrapper with the file set of its layout |
| `make test` | every unit and top-level test, self-checking on fixed seeds from random initial state with assertions and line and user coverage on |
| `make elab` | Yosys elaboration, failing on latches, combinational loops, undriven or multiply driven nets and lost triplicated copies |
| `make formal` | every SymbiYosys task in `formal/` but the deep ones, failing on anything but a pass |
| `make coverage` | the coverage data that `make test` left, 90% of lines and branches per unit and every cover point hit |
| `make mutants` | the 58 deliberate one-line RTL faults of `dv/mutants/mutants.tsv`, each on a copy, against its test |
| `make regress` | the top-level tests of `TOP_SEEDED_TESTS` in `dv/mk/top.mk`, the SEU groups of `dv/mk/top_seu.mk` and the output share unit test again at seeds 2 and 3, `top_soak` with eight rounds at seeds 4 and 5, and `top_coord` with both tables loaded over I2C at seed 4 |
| `make formal_deep` | the deep readout proofs (`*_deep.sby` in `formal/readout/`) |
| `make synth` | full-design synthesis with the stock OpenROAD flow and a timing estimate before placement |
| `make pnr` | layout of every unit through its wrapper in `syn/wrap/`, from one config and SDC, four at a time (`PNR_JOBS`), failing if any layout misses a target; `UNIT=<unit>` lays out one |
| `make gls` | the synthesized netlist in Icarus from X through reset, its trace against the RTL in Verilator and in Icarus, and `top_smoke` on it |

The last five run outside CI, and a release runs each in full. The spy test runs at seeds 1 to 3 in
`make test`, because it shares its five trigger sources out over the three seeds. `make coverage` runs
first any test whose data is missing, and `COVERAGE=0` builds without coverage, as `make mutants` does.
A test listed in `dv/known_issues.txt` is allowed to fail, with its reason, in `make test` and
`make regress` alike.

## Measured results

Each figure was measured on seed 1, unless the row says otherwise, with the make target named in its
row. The targets are the specification's.

| quantity | target | measured | make target |
| --- | --- | --- | --- |
| fragments against the model, 100,000 crossings, one accept per 40 crossings, N = 3, half the stubs valid, ready low 10% of cycles | none lost, duplicated, reordered or corrupted | 2,559 of 2,559 exact | `make top_throughput` |
| crossings with `throttle_o` set in that run | under 1% | 0.000% | `make top_throughput` |
| the same traffic with both outputs enabled, ready low 10% of cycles on each | none lost, `throttle_o` under 1% | 1,286 fragments on each output, none lost, throttle 0.000% | `make top_throughput_both` |
| the same traffic shared by both outputs, each ready in only 30% of cycles at random | every fragment once, exact against the model, `throttle_o` under 1% | 2,572 of 2,572 exact (1,285 on output 0, 1,287 on output 1), every return in its crossing, 1,925 merge-rule decisions all in accept order, throttle 0.000% | `make top_share` |
| the same traffic on output 0 alone at 30% ready, output 1 disabled | every fragment once and exact (throttle reported) | 2,559 of 2,559 exact, 756 of them lost events, each accept's window or lost outcome decided exactly; throttle 48.417% | `make top_share_single` |
| output 1's ready low for good while output 0 pauses and resumes, then output 1 disabled and flushed | output 1 holds at most 16 credits, `throttle_o` released, runs end on freed credits, everything else exact, every accept accounted for | 462,575 passed, 0 failed: output 1 held 16 credits, `throttle_o` released 252 and 300 crossings after the two resumes, 1,126 fragments (593 exact, 533 lost events), the flush dropped 16 and the dropped counter shows 16, no accept without its outcome | `make top_share_stall` |
| back-to-back Resyncs and event-counter resets while both outputs hold fragments | the two streams merged by the specification's rule equal the model's one sequence | 48,161 passed, 0 failed: 81 fragments (41 and 40) merged in the expected order, 41 decisions between two heads, none against accept order, 81 restart counts checked | `make top_share_restarts` |
| each reset alone in mid-traffic with both outputs busy, and an access in the first cycle after each reset | as the specification and the model | 177,397 passed, 0 failed; seeds 2 and 3 passed in runs of their own | `make top_share_reset` |
| output enable changes mid-run, both outputs disabled | as the specification and the model | 100,129 passed, 0 failed: 483 fragments merged (381 and 102), both outputs enabled again 7,600 crossings after both were disabled | `make top_share_enable` |
| output FIFO upsets, one and two bits of data and framing words, and upsets of every voted register of the output share | single data errors corrected, double ones counted, framing flips never change the fragment count or the credits | 131,570 passed, 0 failed | `make top_seu_fifo` |
| output share unit: every ready pattern on both outputs, ties, no eligible output, enable changes inside a fragment, flush, one to three framing flips in first, middle and last words, data single and double errors, two returns in one cycle | as the unit testbench's reference | 48 of 48 checks pass | `make output_share` |
| trigger latency, guard and offset 0, from the rx edge of a stub's second word to its frame, every rx phase, 10 ps steps within 100 ps of each core edge, 20 ps jitter | constant, at most 4 crossings | constant per link; latest link 3.0012 to 3.4972 crossings, other links less their skew 2.9976 to 3.4972 | `make top_latency` |
| trigger latency after receiver restarts, 15 links moved to rx phases near the row edge, near the mid-crossing edge and far from both, 20 ps jitter | at most 4 crossings | at most 3.5008 crossings, no link step over the bound at seeds 1 to 3 | `make top_phase_restart` |
| coordinate conversion at the top: one table loaded over I2C with auto-increment, conversion on for some links, random traffic with accepts and pattern playback, enable changes mid-run, a core reset with conversion on, single and double table upsets | every frame as the model, bit 31 giving each slot's format, fragments raw and exact, table counters and `COORD_STATUS` as the model | 934,606 passed, 0 failed (68,634 converted and 816,474 raw slots); seeds 2 and 3 and both tables loaded over I2C at seed 4 (`make regress`) pass | `make top_coord` |
| trigger latency with conversion on for every link, each step of `top_latency` again | the same as with conversion off | equal for every link at every step, latest link 3.0012 to 3.4972 crossings | `make top_latency_coord` |
| coordinate table access over I2C: auto-increment runs with the carry into the next table and from table 15 to 0, read-back of single and double upsets, the scrubber's count and latch, writes seen by the trigger path, core and receive resets | as the specification and the model | 333,788 passed, 0 failed; seeds 2 and 3 pass | `make top_coord_access` |
| coordinate tables across re-phases: a write-back, a double-error read and a slow-control write at the free edge of stretched crossings | every frame and the table counters as the model, each table access at its free edge | 336,288 passed, 0 failed; seeds 2 and 3 pass | `make top_coord_stretch` |
| coordinate tables with the selector: random tables and rows, every enable pattern, writes in the crossing of their use, write-backs racing slow-control writes, single and double upsets, upsets of the scrubber's held word, of the held code word of a slow-control write and of every voted register, wrong phases | as the testbench's reference, never a valid wrong angle | 2,726,544 passed, 0 failed; 2,752,894 and 2,713,089 at seeds 2 and 3 | `make coord` |
| word errors at 1e-3 on four links | every errored word flagged, other links exact | 245 of 245 errored words flagged, other links exact | `make top_word_errors` |
| readmission after a misplaced, lost or flipped marker, isolated word errors and slips | within two orbits of clean data | met for a marker flipped 4 or 8 crossings after the real one or more than 64 crossings before or after it, a lost marker followed by a flipped one 4 or 8 crossings before the next real one, a flipped marker with LSBs 11, a lost and a misplaced marker on an aligned link, word errors at 1e-3 on four links through a realign-all and on a masked link, `err_consecutive` and `err_in_span` counts one below and at their values, and Resyncs on a searching and on an out-of-range link; slips by 1, 4 and 5 crossings either way and a FIFO slip are readmitted one orbit after the first marker of the new timing, within two orbits of the first word of that timing; slips by 4 either way right after the marker on aligned links of total delay 46 to 59 are taken out of sync by the word that confirms the new arrival and readmitted in the next crossing with the delay moved by 4, slips to a delay past 63 are found out of range there, and lone or lost-plus-flipped markers and slips undone before the confirmation leave an aligned link aligned or to the marker rule; 70 of 70 cases pass at seeds 1 and 2 | `make aligner_spec` |
| readmission of one link of total delay 16 after it loses lock to 80 error-propagation words, once with a single corrupted BC0 marker 4 crossings after the first real marker of its search, once 100 crossings after it and once more than 64 crossings before it, then with four Resyncs 2,000 to 8,000 crossings after a receive reset of the link | readmitted with its own delay within two orbits of the clean data after the last corrupted word, never found out of range, no stub of another crossing delivered valid | 177,730 passed, 0 failed, the link first shown two rows after its real marker enters one orbit later in the near and late rounds; seeds 2 and 3 pass | `make top_align_marker` |
| a link of total delay 55, 30, 12 and 0 losing lock to 80 error-propagation words, then its first real marker lost and a flipped marker 8 or 4 crossings before the next real one | readmitted with its own delay within two orbits of the last corrupted word, no stub of another crossing delivered valid | 225,257 passed, 0 failed, each link shown again 2 to 4 rows after its repeated marker entered; seeds 2 and 3 pass | `make top_lost_marker` |
| the earliest link, 45 to 55 crossings ahead of the latest, slipping by 4 crossings forward right after its marker and later back by 4 | readmitted within two orbits of the slip, its delay moved by 4 each time, other links exact | 114,477 passed, 0 failed; the link back in the second row after the word that confirms its new arrival, 7,127 to 7,128 crossings after the forward slip and 3,568 to 3,569 after the slip back at seeds 1 to 4 (total delays 47, 46, 54 and 53) | `make top_slip_readmit` |
| word errors at 1e-3 on four links from power-up (status, order, LSB and BC0 errors, the marker words kept clean) through the first realign-all and one by `COMMAND` | every link admitted, the first row with the links at M + 21 with M one orbit after the latest first marker, every errored word flagged, other links exact | 263,670 passed, 0 failed, `LINK_MASKED` 0 after both realign-alls; seeds 2 and 3 pass | `make top_error_realign` |
| readmission after a receiver FIFO overflow and an underflow (rx clocks 2 to 4% off, then back) | within two orbits of clean data, other links exact | 3,579 to 3,580 crossings (1.004 orbits) from the slip at seeds 1 to 3, one slip counted each, other links exact | `make top_rx_overflow` |
| randomized soak: word errors, lock loss, slips, link disable and enable, accept bursts with the output stalled, credits run out with resets queued, truncation and window changes, pattern playback, backpressure | every accept gives one fragment in order with a correct CRC, contents and counters as the model | 343,033 checks, 0 failed; eight rounds at seeds 4 and 5: 504,124 and 570,670 checks, 0 failed | `make top_soak`, `make regress` |
| the longer runs: the seeded top-level tests, the SEU groups and the output share unit test at seeds 2 and 3, the eight-round soak at seeds 4 and 5, both coordinate tables over I2C at seed 4 | pass | 45 of 45 runs passed in one run of the whole target with 3 jobs and `COVERAGE=0` (56 minutes beside a layout and a CI run), `top_slip_readmit` at seeds 2 and 3 among them; eight-round soak 504,124 and 570,670 checks, both tables over I2C 1,513,565 checks | `make regress` |
| readout ordering, ownership, nothing lost or duplicated (matcher and event buffer at 2 links) | proved | 13 of 13 tasks pass, with every credit and run entry given back by a free output side in any cycle after the builder has read its fragment, several in one cycle: the item framing of the readout and the event buffer's credit and run ownership proved unbounded by k-induction at 4 credits with 2 run entries and at 1 credit with 1; the matcher's descriptors (accept order, event counter, restart count and mark, row count) unbounded with up to 6 accepts outstanding; descriptor order after the queue, row count and a watched row's data bounded to depth 18 (1,727 s with 2 jobs on a machine at load 18) | `make formal` |
| output sharing (`sey_output_share`): every fragment once, on the output the assignment rule picks, words in order, each credit and run entry returned once, eligibility with the room rule, drain | proved | 5 of 5 tasks pass (451 s with 2 jobs). With the 512-word FIFOs, bounded to depth 10 (179 s) with one flipped data bit and two flipped framing bits on any read: the port words and last flags against the words given to each output, the assignment and the builder's wait against the eligibility rule, returns at last words and flushes, held counts, status and both counters, a held word kept until accepted, `tvalid` low after a flush, a port with ready high stalled at most 3 cycles; 10 of 10 reach conditions covered, the credit limit and the flush of 16 credits at steps 18 and 19 of a steered run. With 8-word FIFOs and 3 words as the longest fragment, the same properties with the same upsets bounded to depth 12 (356 s), an output passed over for want of room at step 8 and a full FIFO at step 10 covered within that bound | `make formal` |
| the readout proofs deeper | proved | since the credit return moved to the outputs, the unbounded queue-delivery and matcher proofs pass again (1,821 s and 1,083 s with 1 job) and the five bounded `readout_deep` tasks have not been rerun; before that, 7 of 7 tasks passed in one run of the whole target: bounded to depth 21 with 4 credits and upsets, 23 without upsets, 22 with 1 credit, and 33 steered to drain four windows; queue delivery under any single upset of each read and the matcher's descriptors with up to 14 accepts outstanding proved unbounded (47 minutes with 3 jobs on a shared machine, 5,400 s limit a task) | `make formal_deep` |
| line and branch coverage | 90% per unit | every unit at or above 97.0% of lines and branches (the aligner's branches the lowest at 97.0%, its lines 98.6%; the output share 97.1% of lines and 100% of branches), 87 of 87 cover points | `make coverage` |
| mutants, 58 deliberate one-line faults | every mutant killed, at most two waived | 57 killed (the 10 rows of the output share, m45 to m54, the 4 of the aligner's search, m55 to m58, and the 3 of its counters and new out-of-sync cause, m59 to m61, among them), 1 waived (m27), no survivor | `make mutants` |
| synthesis of the full design | none set | 390,171 cells (205,085 after buffering), 12.96 mm2 with 73 SRAM macros (16 of them the coordinate tables, 4 the output FIFOs), all 385 triplicated registers keep three copies | `make synth` |
| timing of the synthesized netlist before placement, ideal clocks, no wires | no negative slack | setup +3.84 / +5.12 ns, hold -0.61 / -0.22 ns (slow / fast); the worst hold paths end on SRAM macro inputs, which are repaired only after clock-tree synthesis, and the worst fast-corner setup path is a receiver crossing | `make synth` |
| paths between the receive clocks and the core in that netlist, each a data path of at most 6 ns | no negative slack | receive to core, 976 endpoints: +3.84 / +5.12 ns, minimum-delay slack +0.43 / +0.18 ns; core to receive, 160 endpoints: +4.50 / +5.38 ns, minimum-delay slack +0.44 / +0.19 ns (slow / fast) | `make synth` |
| netlist from X in Icarus, 60 cycles of reset, 8,000 cycles of traffic | every output 0 from the first core edge with `rst_core_ni` low, every control output known after reset | 6 of 6 checks pass on the netlist with both outputs, `m1_axis_*` among the outputs checked (637 s in Icarus on a loaded machine); its 3,997 trigger frames and 168 stream words equal those of the RTL in Verilator, and so do those of the RTL as Yosys elaborates it, run in Icarus with the kit's macro models; `m1_axis_*` are left unconnected and not checked | `make gls_reset` |
| `top_smoke` on the netlist (cell functions in Verilator) | pass | 61,042 passed, 0 failed on the netlist with both outputs, in a 233 s run after 732 s to flatten and build; the test leaves output 1 disabled, so all 83 fragments leave on output 0 | `make gls` (its smoke step) |
| RTL from random state, reset pins low from power-up, then a reset between two edges | every output 0 from the first core edge with `rst_core_ni` low | 384 passed, 0 failed at seeds 1, 2 and 3 | `make reset_edge` |

## Layout

`make pnr` lays out every unit through its wrapper in `syn/wrap/` with the stock OpenROAD flow, to a
routed layout with extracted parasitics, from one config (`syn/config.mk`) and SDC
(`syn/constraint.sdc`), at 80 MHz with 4 ns maximum and 1 ns minimum delay on every port. It runs four
layouts at a time (`PNR_JOBS`, with the cores shared among them) and fails if any layout has an unrouted
net, a global-route overflow, a router DRC or antenna violation, or negative setup or hold slack at the
slow or fast corner, or if one of these reports is missing. `make pnr UNIT=<unit>` lays out one unit.
Paths between two receive clocks are cut, and every path between a receive clock and the core is
bounded as a data path of at most 6 ns without clock latency, which the specification's latency budget
counts. `make synth` and the link_rx layout report these crossing paths at both corners.

The full top is past the 40,000-cell limit for one layout (205,085 cells after buffering and 73 SRAM
macros in `make synth`), so it is laid out unit by unit, three units at a reduced size. The aligner and
the pattern unit are laid out with their `Links` parameter at 4 of 16 in the wrapper, so every per-link
path is there and only the trees across links are narrower. The coordinate tables are laid out with the
full selector and 8 of their 16 tables (`SEY_COORD_LINKS`, default 8). Besides the units, the top
module holds only the core reset synchronizer, the primitive that link_rx also holds, and the timing
copies, one of which the fast-command wrapper passes its outputs through.

Hold is repaired to a margin of 0.2 ns, except in the aligner (0.35 ns) and the coordinate tables
(0.5 ns), where the hold slack on the macro inputs fell by about 0.25 ns from the global-route estimate
to the routed parasitics. The aligner also repairs slew to 60% of the 2.5 ns limit and setup to a 0.2 ns
margin, because the long nets of its delay-line decode lost more than 0.8 ns to routing in an earlier
layout. A hold margin of 0.5 ns in the aligner put delay cells on that decode path, which then had
-1.14 ns at the slow corner. The worst path of the coordinate tables runs from a row port through the
ranking to the frame register. The path from a table macro through the decode and the slot multiplexer
to the frame register has +0.81 ns at the slow corner.

| unit | standard cells | setup slow / fast | hold slow / fast | unrouted nets | router DRC | run time |
| --- | --- | --- | --- | --- | --- | --- |
| link_rx, one instance | 4,425 | +1.61 / +1.84 ns | +0.44 / +0.19 ns | 0 | 0 | 52 min |
| aligner, 4 of 16 links (4 macros) | 23,343 | +0.03 / +2.93 ns | +0.31 / +0.16 ns | 0 | 0 | 166 min |
| pattern, 4 of 16 links (4 macros) | 8,391 | +1.75 / +4.29 ns | +0.15 / +0.10 ns | 0 | 0 | 72 min |
| selector | 8,546 | +0.94 / +5.57 ns | +0.50 / +0.20 ns | 0 | 0 | 176 min |
| coordinate tables with the selector, 8 of 16 tables (8 macros) | 13,469 | +0.22 / +3.77 ns | +0.50 / +0.24 ns | 0 | 0 | 151 min |
| latency_buffer (11 macros) | 17,223 | -0.24 / +4.97 ns | +0.46 / +0.19 ns | 0 | 0 | 130 min |
| trigger_matcher | 17,783 | +2.02 / +3.62 ns | +0.47 / +0.19 ns | 0 | 0 | 125 min |
| event_buffer (15 macros) | 25,781 | +0.12 / +2.65 ns | +0.46 / +0.16 ns | 0 | 0 | 248 min |
| event_builder | 4,339 | +1.22 / +4.27 ns | +0.47 / +0.19 ns | 0 | 0 | 51 min |
| fast_cmd with one timing copy | 1,253 | +3.18 / +3.98 ns | +0.70 / +0.28 ns | 0 | 0 | 18 min |
| output_share (4 macros) | 7,718 | +0.66 / +2.97 ns | +0.11 / +0.05 ns | 0 | 0 | 112 min |
| control (slow control and monitor) | 22,269 | +3.40 / +6.40 ns | +0.47 / +0.20 ns | 0 | 0 | 225 min |

Every row is a layout of this RTL with the settings of this config, run through `syn/pnr.sh` in groups
of one to ten units side by side, with two cores each on this 8-core machine and other work beside them,
so the run times are long. No single run of plain `make pnr` was made on this RTL, and it fails on the
latency buffer (see the known issues).
In the link_rx layout the paths from the receive clock to the core (61 endpoints) have +3.09 / +4.86 ns
and those back to the receive clock (10 endpoints) +1.61 / +1.84 ns against their 6 ns bound, with at
least +0.19 ns of minimum-delay slack. The worst of them, and of the whole link_rx layout, runs from the
wrapper's `order_slip_i` port, whose 4 ns input delay stands for the register file, to its first
synchronizer flop. The latency buffer, event buffer, aligner, pattern unit and coordinate tables place
their macros by hand (`syn/macro_place.tcl`) in rows whose pin edges face a shared channel. The wrappers
tie the fields that their unit does not read in shared modules (`syn/wrap/sey_timing_unpack.sv`,
`syn/wrap/sey_aligned_unpack.sv`).

## Known issues

Tests allowed to fail are listed in `dv/known_issues.txt` with their reasons.

- The full 16-link aligner and pattern unit are laid out only at 4 links, because of their port and cell counts.
- The coordinate tables with the selector are laid out clean only at 8 of 16 tables. With all 16, global routing overflowed in both attempts: 1,296 overflows in four columns and two channels, where only the column gaps joined the channels, and 10 in two columns either side of a 400 um gap, near the port edge (`SEY_COORD_LINKS=16 make pnr UNIT=coord`, not run again on this RTL).
- The top-level coordinate tests load one table whole over I2C and fill the others through the macro models, telling the model each write, and the full load of two tables over I2C runs only in `make regress` (`top_coord_long_seed4`). The data-ready bounds after a `COORD_DATA` or `COORD_ADDR` access are checked in the unit test, not at the top.
- The code words held for a table write, by the coordinate port for a `COORD_DATA` write and by the scrubber for a write-back, are plain registers and not triplicated. An upset of either leaves an entry with a single or double error, which the scrubber handles once its table is enabled, and never a valid wrong angle.
- Paths between units are timed only in the synthesis estimate, which has no wires and repairs no hold; its worst hold paths end on SRAM macro inputs.
- The stub position that addresses the coordinate tables leaves the aligner's output mux combinationally, so the path from the aligner's delay-line word register to the 16 table macros is one of those paths between units. The layout of the tables allows the aligner side 4 ns of that path (the port input delay).
- The latency buffer layout misses setup at the slow corner by 0.24 ns (`make pnr UNIT=latency_buffer`,
  one run of this RTL, so `make pnr` fails). The path runs from the wrapper's configuration port, with 4 ns
  of input delay, to an address input of a latency-memory macro. The hold repair put seven delay cells,
  4.8 ns in all, on it, because the same segment also carries the port's 1 ns minimum-delay path to that
  address input, whose hold requirement at the slow corner is large. A layout of an earlier design of this
  unit, before the SDC bounded the crossing paths, closed at +0.30 ns. No repair was tried in this release.
- OpenSTA has no bus-skew check, so the skew between the bits of a Gray pointer or count is bounded only
  through the 6 ns data-path bound of each crossing path.
- The model follows a searching link's run at the pins, a FIFO latency ahead of the delay line, and
  predicts its readmission and out-of-range verdicts as a window of rows rather than an exact crossing:
  rows are masked before the confirming word, settled by the frames up to the later of the last errored
  or out-of-step word plus 2 * orbit + 6 crossings and the confirming word plus the FIFO latency plus 3,
  and exact after that. Where it does not know a crossing's arrival counter it takes the last 64 words
  for the block of 64, and a count reached only there leaves the run open. It does not model FIFO parity
  errors in the search. A realign-all whose lock-wait end or link entries it does not follow is not
  predicted, its runs go on without the freeze from M to M + 20, and its rows stay open until the
  hand-over. It applies a Resync to the links out of range in the Resync's own crossing rather than in
  the next one. After a receive reset it takes the first word-phase setting as a possible FIFO restart
  and opens the readmission window 34 crossings later, because no pin shows whether the FIFO restarted,
  and it keeps taking a clock stop or return as such a reset.
- Two corrupted markers exactly one orbit apart, before a searching link's first real marker, give a
  confirmed wrong arrival, because they look like a real marker followed by one corrupted marker. A real
  slip followed by a corrupted marker exactly in the old marker crossing one orbit later confirms the old
  arrival. A slip is found only when the arrival of the new timing is confirmed, an orbit after its
  first marker. A realign-all whose measurement ends before then forms its reference from the old
  arrival, and the link goes out of sync at that confirmation and is readmitted against that reference,
  or found out of range. The two marker cases each need two faults at exact crossings, and none of the
  three is tested.
- An error on one of a link's first two marker words after the start of a realign-all's measurement
  delays its confirmation by one orbit, which keeps the measurement to its limit of E + 2 * orbit + 2 and
  leaves that link to the search. `top_error_realign` keeps the marker words of its errored links clean
  for this reason, and the word one orbit after the marker it corrupts itself, and the unit tests place
  at most one corrupted marker in an orbit. Corrupted markers with LSBs 00 before a link's first real
  marker are rare in its runs, and the test does not record where they fell.
- The gate-level runs use the stock cell models in Icarus and the cells' Liberty functions in Verilator, with no timing annotation.
- An unchanged link whose receive clock edge lies within a few ps of the jitter limit at the row edge can still move by one row at a restart, because the pointer samples cannot tell it from a moved link (specification, Link receiver); with the guard at 0 the latest link then stays masked until a realign-all.
- Two-copy upsets of readout control state and of the strobe copies can lose, duplicate or merge fragments or stop the readout until a core reset, as the specification states, and are not tested.
- `top_seu_double_copy` holds every assertion of the design off for its upset windows, because Verilator 5.052 ignores the scope given to `$assertoff`, and the model then checks fragment form, CRC, count and order only. After a two-copy upset of a configuration register it writes the register back (with a Resync for an active shadow value), and after one of the crossing counter it sends a crossing-counter reset, as the specification's restore column says, so it checks recovery and not the wrong behaviour in between. Its two-copy upsets of the coordinate voters run with the tables neither filled nor enabled, so they check only that readout and the access port go on working.
- End-to-end order at the builder port is proved unbounded only in two parts (the matcher writes in accept order, the queue delivers what was written); as a whole it is bounded to depth 18, and the data of a watched row is bounded.
- The output-share proof at 512 words lets each output hold at most 30 words, so it never reaches the room rule and is bounded to depth 10. The room rule and full FIFOs are proved only with 8-word FIFOs and fragments of at most 3 words, bounded to depth 12. A 16-word FIFO with 6-word fragments fills at step 18, past the depth that a bounded proof reaches in the time of a CI task. The harness carries auxiliary invariants for k-induction, which did not finish within the time of a CI task at 512 words and fail the induction step of depth 4 at 16 words.
- The matcher's descriptor proof allows at most 6 accepts outstanding (14 in `make formal_deep`), and the general bounded proofs with 4 credits stop at depth 21 (23 without upsets), short of the drain of four windows at step 32 that only the steered proof reaches.
- The unbounded event buffer proof leaves every macro read free, and its drain and offer bounds stay bounded, because they are not inductive without a measure of the ring's remaining work.
- Mutant m27 is waived: its line acts only in a crossing without a row strobe, which the latency buffer never produces.
- The model does not predict the rows between the earliest end of a realign-all and its hand-over after a core reset, a re-phase or a receiver restart, and checks `throttle_o` within 11 crossings.
- The model places each credit or run-entry return in the crossing of its fragment's last-word handshake, or of the flush that dropped it. A flush that drops no word at the port shows no crossing, so the model bounds it to the 160 crossings after the command. A run of no events returns its entry when the builder takes its descriptor, which no pin shows, and the model models neither such a run nor one of 16,777,215 events.
- The model's own unit test depends on the order of its cases: the coordinate case fails when the stalled-output case runs before it, because its expected frames count the crossings before it. The stalled-output case runs last, and the cause is not traced.
- The model takes the crossing of a receiver FIFO slip from the frames and checks it only against the FIFO growth it implies, because it does not model the FIFO.
- The SEU campaign's output FIFO upsets take the address of a waiting word from the FIFO pointers in the design, because the specification gives no FIFO address. Few framing upsets land on a last word (one of six at seed 1), and three-flip framing upsets are not tested. The groups run at seed 1 in `make test` and at seeds 2 and 3 in `make regress`.
- Each descriptor episode of the SEU campaign takes two `OUTPUT_ENABLE` writes, so the shortened campaign of `top_seu_desc` reaches only about two episodes and injects each kind it did not reach after it. Each descriptor kind therefore sees one upset a seed (seeds 1 to 3 pass, about 76,200 checks each). `make top_seu_rows` passes with the same episodes (91,946 checks).
- The SEU campaign finds each word in a memory by searching the contents, because the specification gives no memory word layout, and skips a descriptor upset where the descriptor cannot be picked out (none in `top_seu_desc` at seeds 1 to 3).
- Spy captures are compared only through an I2C read-back (about 265,000 crossings a capture), so each seed reads two of its five captures in full (one at seed 3) and a few words around the trigger of the others; `+spy_read_all` reads all five.
- A ring row that the event buffer reads ahead relies on the SRAM macro holding its output across write cycles, which the datasheet's timing diagram shows but its text does not state, and an upset of such a row is neither seen nor counted.
- A ring double error past the truncation limit is checked only in the model's own test, a run whose count fills only by forcing the count, and only single-bit upsets of the ring's held code word are tested.
- The latency-buffer checker compares rows by an 8-bit tag per link and skips words a double error made errored, and the fast-command checker stops checking the crossing counter after a lost crossing until the next crossing-counter reset.
- The trigger matcher keeps one triplicated window slot more than it can use (at most K + N - 1 are in use).
- The PRBS unit test's earlier failure in its coverage build no longer occurs, and its cause was not confirmed.
- No fragment leaves the netlist on output 1. `make gls_reset` checks `m1_axis_*` through reset and after it, but output 1 stays disabled from reset there, as it does in `top_smoke`.
- The output-share unit is not laid out within the full chip. A FIFO of fewer than 512 words still takes whole 512-word macros.
- A clean-clone CI run took 46 minutes with other runs beside it, over the half hour aimed at. The top-level runs under coverage take most of it, the three spy runs about 8 minutes each.
- Test and proof limits are wall-clock times (2,000 s a top-level test, 3,000 s a formal task), so a heavily loaded machine can fail a run that passes on a quiet one.
