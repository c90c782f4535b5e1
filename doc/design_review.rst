Design review record
====================

The architecture plan was reviewed before design work by reviewers who had only the requirements and the
plan, a second time later by reading the plan against the requirements, a third time when the trigger
latency, the receiver FIFO start, PRBS mode, the spy and the timing copies changed, and a fourth time for
the latency margin and the coordinate conversion, and a fifth time for the second readout output, with
the specification's readout sections. The last table holds faults of the alignment search and the
receiver clock crossings that were found later, by working cases of corrupted markers, Resyncs, slips and
crossing paths through the specification and the design. Each finding below was worked through the plan
as a concrete case. The table gives
the case, its severity, the fix that the design carries, and the test or run that covers it. A test named
here is a make target of ``make test`` or ``make regress`` unless the row says otherwise.

First review
------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-1
     - One corrupted order marker re-phased the word pairing, the next pair failed too and the link was
       masked, so at a 1e-3 word error rate a link would almost never stay admitted.
     - high
     - Free-running word phase. A single wrong marker flags its stub only. The phase moves only after a
       programmable number of consecutive crossings with both markers wrong.
     - ``top_word_errors``; ``link_rx`` (single wrong marker); ``aligner_spec`` (1e-3 errors on four links)
   * - DR-2
     - The link mask did not travel with the rows. With a large depth, an accept after a readmission
       read rows stored while the link was masked and the header called the link live.
     - high
     - The aligned word carries a 2-bit status. The matcher ORs the masked status over the window into
       the header.
     - ``top_mask_readmit``
   * - DR-3
     - The latest link had delay 0 and could not be realigned after relocking one crossing later.
     - high
     - The reference sits two crossings after the latest arrival, automatic delays run from 0 to 65, and
       the first alignment waits for every enabled link to lock or for a timeout. Replaced by DR-13: the
       guard is now a register field with reset value 0.
     - ``aligner_spec`` (relock of the latest link one and two crossings later); ``aligner``
   * - DR-4
     - The latest BC0 was taken as a plain maximum over a circular orbit, so a spread across the orbit
       boundary left the truly latest link out of range.
     - high
     - Arrivals are compared modulo the orbit within a 64-crossing span (see also R2-2).
     - ``top_orbit_wrap``; ``aligner_spec`` (arrivals at 3560 and 3 with orbit 3564, and at 124 and 3 with orbit 128)
   * - DR-5
     - A run of lost events could be queued ahead of an earlier window, or collide with a window close on
       the single descriptor write slot. An event-counter reset inside a run made its later counters
       wrong.
     - high
     - Descriptors are written once, at window close, in accept order. A run ends at a freed credit or a
       reset and is written at the later of its end and its first event's would-be close. 60 entries are
       credits and 4 are run entries.
     - ``top_backpressure`` (credits freed against every window close, an event-counter reset during a full stall); ``matcher_credit_close``; ``matcher_resets``
   * - DR-6
     - The header carries the truncation flag but went out before any row was read, and the descriptor
       held no count.
     - medium
     - The matcher counts each window's words into its descriptor.
     - ``top_truncation``; ``event_builder`` (limits 128, 127, 64, 16, 5, 1, and values that act as them)
   * - DR-7
     - Depth and window size taken at a Resync moved the read address under an open window, and a global
       offset change shifted every link at once unseen.
     - high
     - Depth, window size, orbit length and global offset are shadowed and take effect after a Resync at
       the first crossing with no window open or pending. A status bit shows it.
     - ``top_shadow``; ``matcher_shadow``; ``aligner_spec`` (global offset applied mid-run)
   * - DR-8
     - A slip by a multiple of four crossings kept the crossing LSBs matching, so about two orbits of
       wrong data went unflagged and readmission took three orbits.
     - high
     - Every receiver slip and restart declares the link out of sync at once, one orbit with a single
       misplaced marker is enough, and clean data is counted at the input. A transmitter slip by a
       multiple of four is seen at the next BC0, as the specification states.
     - ``aligner_spec`` (slips by 1, 4 and 5 crossings, a FIFO slip, a BC0 one crossing early, each with the readmission time against two orbits); ``top_rx_overflow`` (a receiver FIFO overflow and an underflow from receive clocks off frequency, readmission against two orbits)
   * - DR-9
     - A double error in a descriptor lost the run count, event counter or ring address, breaking the
       one-fragment-per-accept rule.
     - high
     - Every descriptor is kept in two SECDED copies in separate macros. The builder flags a fragment
       only when both fail and checks the event counter against its own.
     - ``matcher_ecc`` (double errors in one copy and in both copies)
   * - DR-10
     - An rx reset alone emptied the FIFO from the write side only, and old entries passed the crossing
       check. A core reset never reached a receive side whose clock had stopped.
     - high
     - Every FIFO start goes through a flush request and acknowledge. The link is errored until the FIFO
       has refilled, and a stopped receive side never acknowledges.
     - ``link_rx``; ``top_reset_rx`` (rx reset alone, a core reset with one rx clock stopped); ``top_reset_core``
   * - DR-11
     - The trigger latency was counted from the aligned row, leaving the receiver and aligner latency
       unbounded, about 7 crossings from the pins.
     - high
     - Latency is measured from the pins less the alignment delay and must be at most four crossings.
       The FIFO starts one entry deep and short delays are served from registers. The third review
       reversed the part that left the guard out of the four crossings (DR-12, DR-13).
     - ``top_latency``; ``link_rx`` (receiver latency at five rx clock phases across the period, 21
       phases within 100 ps of a core edge with jitter, and a random phase for each seed)

Second review
-------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - R2-1
     - Under a plain overload each freed credit ended a run, so the four run entries filled without any
       reset and a fifth run had no descriptor.
     - high
     - A freed credit ends a run only while at least two run entries are free, so the last entry stays
       for a reset.
     - ``matcher_overload``; ``top_overload``
   * - R2-2
     - One link with its BC0 far from the others was seen first at a realign-all, wrapped the good links
       out of range and left only the faulty link live.
     - high
     - The reference comes from the 64-crossing span, modulo the orbit, that holds the most links. Links
       outside it are masked as out of range.
     - ``top_bc0_off``; ``aligner_spec``; ``aligner``
   * - R2-3
     - The plan's stage figures added up to 4.5 to 5 crossings from the pins, over the four-crossing
       limit.
     - high
     - The path is budgeted in core cycles: one input register, three to four cycles through the FIFO
       started one entry deep, one cycle in the aligner with short delays served from registers, two in
       the pattern multiplexer and selector, one output register. The guard stays part of the alignment
       delay that DR-11 subtracts.
     - ``top_latency``; ``link_rx`` (receiver latency at five rx clock phases across the period, 21
       phases within 100 ps of a core edge with jitter, and a random phase for each seed)
   * - R2-4
     - A frozen transmitter repeating one stub matched the crossing LSBs every fourth crossing, never
       reached the consecutive-error count and sent a false top-quality stub every fourth crossing.
     - high
     - A link is also declared out of sync when its errored crossings within a 64-crossing block reach a
       programmable count.
     - ``top_frozen``; ``aligner_spec`` (frozen transmitter)
   * - R2-5
     - Rows written before a core reset or a change of offset were read after it as valid, so a fragment
       could carry old stubs or the same stubs twice.
     - high
     - The latency buffer counts rows written since the last core reset or aligned-stream discontinuity.
       Older rows are delivered errored with zero stubs and flag the window stale.
     - ``top_reset_core`` (depth 500, windows after the release flagged stale); ``tb_latency_buffer``
   * - R2-6
     - Two strobe re-phasings cost the core two cycles, every FIFO gained an entry and all data moved by
       one crossing with no flag.
     - high
     - After a re-phase every link FIFO restarts through the flush handshake and a realign-all runs.
     - ``top_rephase``; ``aligner_spec`` (realign command and re-phase)

Third review
------------

The third review reversed the second review's decision that the guard is part of the alignment delay:
the guard is latency that the chip adds, so the budget counts it (R2-3 stands).

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-12
     - Worked as a timeline in core cycles, an input stage and a selector stage of two cycles each plus the
       wait for the row edge gave 8.98 cycles from the pins, and one late pointer sample at the FIFO start
       moved the read point by a whole crossing.
     - high
     - The budget is a timeline from the sampling rx edge. Each link chooses its FIFO read cycle at the
       start from eight pointer samples, one cycle after an on-time sample, so one late sample is
       tolerated. The pattern multiplexer moved into the aligner's output register.
     - ``top_latency`` (every link over the core period, 10 ps steps within 100 ps of each core edge,
       20 ps jitter); ``top_near_edge``; ``link_rx`` (late samples on both sides of a core edge)
   * - DR-13
     - With the guard at 0, the latest link that relocks one crossing later, slips one crossing late or
       leaves PRBS mode later than the reference cannot be readmitted without moving every other link.
     - high
     - A restart away from the core edges chooses the same read point again, and one whose pointer
       samples see both phases keeps the link's read point, so unchanged transmitter timing returns to
       the same row. A link last seen at the row edge samples on, up to 32 entries, while every entry
       shows in one phase. The exceptions are a start within the jitter of a core edge whose 32 samples
       all show in one phase, and a start whose last choice saw one phase and whose eight samples all
       show in the other (see the README's known issues). A later return stays masked, is reported out
       of range and counted, and needs a realign-all. The guard (``ALIGN_CONTROL``, 0 to 3) buys that
       margin with latency.
     - ``top_relock_latest`` (near-edge and mid-period phases, guard 0); ``top_late_slip`` (guard 0 and
       2); ``aligner``; ``link_rx`` (rows after restarts within the jitter of a core edge)
   * - DR-14
     - A guard of 3 pushed a link 63 crossings ahead of the latest to delay 66, outside the old range.
     - medium
     - The automatic delay covers a skew of 0 to 63 plus the guard.
     - ``top_guard`` (skew 63 at guard 3); ``aligner``; ``aligner_spec``
   * - DR-15
     - A re-phase stretches a crossing, so every read point slips one cycle and latency grows with each
       re-phase.
     - medium
     - As R2-6: every FIFO restarts and a realign-all runs after a re-phase, which sets the read points
       afresh.
     - ``top_rephase`` (latency after each re-phase within one core cycle of before)
   * - DR-16
     - A per-unit single-flop copy of the crossing strobe lets one upset step all three copies of the state
       behind it, skipping a latency-buffer row with clean SECDED.
     - high
     - Each unit and each link receiver takes its own copy of the crossing strobe in a triplicated
       register loaded from the flywheel's next state, so the copy equals the flywheel's strobe in every
       cycle. The copy forms phase from that strobe and the flywheel's stretch signal, because the strobe
       that starts a stretch arrives in the stretch cycle itself. A bound checker compares every copy with
       the flywheel in every cycle, and every copy's voter reports to the SEU counter.
     - ``top_seu`` (every copy upset, seeds 1 to 3); the copy checker in every top-level test

Fourth review
-------------

The fourth review worked the latency budget again, after a receiver start was found to put the latest
link over the bound by up to the receive clock jitter.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-17
     - The latency budget reached exactly 8 core cycles at its worst receive clock phase, which left no
       margin. A read point kept over a receiver start, or one chosen from pointer samples that all
       landed late, lies a cycle after the budget, and put the latest link over four crossings by up to
       the receive clock jitter.
     - high
     - The receiver decodes and pairs the words at the pins and writes a stub into its FIFO at the edge
       that samples the second word, without an input register. The budget now ends at 7 cycles, one
       short of the bound, so every read point the receiver can choose stays within 8 cycles with the
       jitter.
     - ``top_phase_restart`` (seeds 1 to 3); ``top_latency``; ``link_rx``
   * - DR-18
     - A re-phase stretches a crossing while the FIFO takes up the extra core cycle, so the latency
       could grow by a cycle with each re-phase.
     - low
     - None needed. Every FIFO restarts and a realign-all runs after a re-phase, so each read point is
       chosen afresh.
     - ``top_rephase`` (latency measured after each re-phase)

Fourth review, coordinate conversion
------------------------------------

The fourth review also worked the coordinate tables through the changed plan. They convert the position
of each selected stub into a global angle.

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-19
     - A table that was never loaded holds random bits. A scrubber over all 16 tables counted thousands of
       uncorrectable entries on every pass and saturated the counters, a trigger path that counted its
       own reads counted one upset at a busy position in every crossing until it was scrubbed, and a
       real double error could not be located.
     - medium
     - The scrubber reads only the tables of enabled links and alone counts table errors, so each upset
       is counted once. It latches the table and entry of the first uncorrectable entry in
       ``COORD_STATUS`` and overwrites that entry with the reserved angle.
     - ``top_coord`` (single and double upsets in enabled and disabled tables, the counters and the
       latched entry against the model); ``top_coord_access`` (read-backs of upset entries count
       nothing, one count and one latch for each upset found by the scrubber); ``coord``
   * - DR-20
     - After a core reset or a change of ``COORD_ENABLE`` the trigger received raw slots where it
       expected converted ones, or the reverse, and nothing in a slot told them apart.
     - medium
     - Stub bit 31 of every slot gives its format, 1 raw and 0 converted. The selector sets it in every
       raw slot, which changes only pattern words because a competing link word has passed its order
       check. The angle is 12 bits, so every payload bit outside the position still fits.
     - ``top_coord`` (enable changes mid-run and a core reset with conversion on, every frame against
       the model)
   * - DR-21
     - An upset of the scrubber's held word after its correction was encoded afresh on write-back into
       a valid code word with a wrong angle, which no later read could detect.
     - low
     - The scrubber writes back the code word as it was read with only the located bit inverted, and
       writes a constant code word, that of the reserved angle, over a double error.
     - ``coord`` (upset of the held word, after which the entry decodes with a single or double error
       and never as a valid wrong angle)
   * - DR-22
     - The plan's macro count left out the 16 tables.
     - low
     - The physical plan counts 69 macros, 16 of them the 256 x 32 tables.
     - ``make synth`` (macro count 69)

Review of the second readout output
-----------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-23
     - With credits returned at the port, an output whose ready stayed low kept the credit of every
       fragment in its FIFO. Choosing the output with fewer words filled both FIFOs in turn during a pause
       of the other output, 30 or more credits were stranded, ``throttle_o`` never fell to its low mark,
       and stranded run entries kept runs from ending on a freed credit. A disabled output still had to
       send what it held.
     - high
     - An output takes a new fragment only while it holds fewer than 16 window credits and no fragment
       that returns a run entry. A flush command empties a disabled output's FIFO, returns its credits and
       run entries and counts the dropped fragments.
     - ``top_share_stall`` (output 1 stalled for good while output 0 pauses and resumes, then disabled and
       flushed); ``output_share`` (eligibility, flush)
   * - DR-24
     - The last flag and return kind, stored as three copies, were outvoted by two flips in one word (a
       multi-cell upset, or two upsets while the word waits behind a paused output). A fragment split with
       an extra credit return, or two fragments joined with one credit lost, with nothing detected.
     - medium
     - The framing field is one of four code words at distance 6 in 9 bits, so two flips are corrected and
       three detected, and it stays encoded up to the port register. A field that does not decode never
       returns a credit.
     - ``output_share`` (one, two and three flips in the framing field of first, middle and last words);
       ``top_seu_fifo`` (one- and two-bit upsets of FIFO words at the top)
   * - DR-25
     - At low load fragments alternate between the outputs. After a Resync and then an event-counter
       reset both outputs showed a fragment with event counter 0 at their heads, and the receiver could
       not tell their order from the event counter.
     - medium
     - Header 2 and trailer 0 carry a 2-bit count of event-counter restarts in flag bits 7:6, and the
       specification gives the merge rule on that count and the event counter, with its limit.
     - ``top_share_restarts`` (back-to-back Resyncs and event-counter resets while both outputs carry
       fragments, the two streams merged by the stated rule against the model's single sequence)

Alignment search and receiver crossings
---------------------------------------

.. list-table::
   :header-rows: 1
   :widths: 5 35 8 30 22

   * - Id
     - Failing case
     - Severity
     - Fix
     - Covering test
   * - DR-30
     - A searching link took the latest clean marker as its arrival. One clean word with its BC0 bit
       flipped four or eight crossings after the real marker readmitted the link with a delay four or
       eight crossings short, and for about an orbit its rows carried stubs of another crossing as
       valid. A flipped marker more than 64 crossings away found the link out of range at once, and it
       stayed masked with clean data until a Resync.
     - high
     - A word that disagrees with the arrival its clean run holds, a marker elsewhere or none at the
       arrival's crossing, starts a new run. An arrival is confirmed once its run has lasted one orbit,
       and a masked link is readmitted or found out of range only on a confirmed arrival, never in a
       crossing whose word ends its run.
     - ``aligner_spec`` (a flipped marker 4 and 8 crossings after the real one, more than 64 crossings
       before and after it, an aligned link with a lost and a misplaced marker in one orbit);
       ``top_align_marker``; ``aligner``
   * - DR-31
     - A realign-all ended its measurement once every link had one marker after ``E``. A flipped marker
       on the latest link before its real one formed the reference without that link's real arrival,
       and the link stayed out of range until the next realign-all.
     - high
     - The measurement starts every link's run afresh at ``E`` and ends when every link that takes part
       has a confirmed arrival, at the latest in ``E + 2 * orbit + 2``. No marker gives an arrival from
       the end of the measurement to the admission.
     - ``aligner_spec`` (realign-all with a flipped marker on the latest link); ``aligner``
   * - DR-32
     - A Resync dropped the run and the arrival of every masked link, so Resyncs less than an orbit apart
       held a link with clean data masked for as long as they came.
     - medium
     - A Resync restarts only links that are out of range. A masked link keeps its run and its arrival.
     - ``aligner_spec`` (Resyncs every quarter orbit on a searching link, a Resync on an out-of-range
       link); ``top_align_marker`` (Resyncs after a receive reset)
   * - DR-33
     - The receive clocks were declared asynchronous to the core and nothing bounded the delay of the
       crossing paths or the skew of a Gray pointer's bits, while the latency budget took the write
       pointer's path to its synchronizer as zero.
     - medium
     - Every path between a receive clock and the core is constrained as a data path of at most 6 ns at
       both corners, and the latency budget counts that delay.
     - ``make synth`` and ``make pnr UNIT=link_rx`` (crossing slacks at both corners, outside CI)
   * - DR-34
     - An arrival was confirmed once its run had lasted one orbit, counted from the run's first word. A
       run whose first real marker was lost in a clean word went on for an orbit with no arrival, and
       its next marker was confirmed at once. After a lock loss, one lost marker and one flipped marker
       eight crossings before the next real one readmitted the link with a delay eight crossings long,
       and for about 4,400 rows its stubs of another crossing were delivered as valid.
     - high
     - An arrival is confirmed only when its marker enters again in the same crossing of a later orbit
       of its run. A word that passes the status tests without the marker in that crossing takes the
       confirmation away whatever its LSBs, and a single readable marker elsewhere in the orbit before
       it becomes the arrival. A marker is readable only with LSBs 00, judged by its own LSBs, so a
       flipped marker with other LSBs gives no arrival and a slip by four crossings is found at orbits
       that are no multiple of four.
     - ``aligner_spec`` (a lost marker and a flipped marker four and eight crossings before the next
       real one, a flipped marker with LSBs 11, slips by four crossings on a searching link and by four
       either way on an aligned link at an orbit of 3,563); ``top_lost_marker``; ``top_align_marker``;
       ``aligner``
   * - DR-35
     - Every word that was not clean ended the run, so a link with word errors at 1e-3 saw an orbit of
       clean words about once in 1,250 attempts. The first realign-all after a core reset ran its
       measurement to its limit, admitted the clean links more than two orbits after ``E`` and left the
       four errored links masked for about 170 orbits.
     - high
     - An errored word, a word that is not readable or disagrees with the arrival, ends the run only at
       the counts that take an aligned link out of sync (``err_consecutive`` consecutive, ``err_in_span``
       within a block of 64 crossings) or with a restart or slip flag. Isolated errors leave the run and
       its arrival as they are, so an errored link is confirmed one orbit after its first marker.
     - ``aligner_spec`` (errors at 1e-3 on four links through a realign-all and on a masked link, the
       ``err_consecutive`` count); ``top_error_realign``; ``aligner``
   * - DR-36
     - An aligned link left only by the marker rule, at the end of the aligned orbit after the one that
       carried its new marker, although its search had confirmed the new arrival by then. After a slip
       by four crossings the earliest link, with a total delay of about 50, came back 7,178 to 7,186
       crossings after the slip, two orbits plus its total delay.
     - medium
     - The word that confirms an arrival giving a delay other than the link's, or one out of range,
       takes the aligned link out of sync at once. The delay follows the new arrival in that crossing and
       the link is readmitted in the next, so a slip by a multiple of four crossings with clean words
       from crossing ``s`` comes back by ``s + 2 * orbit``. The confirmation still needs the marker twice
       in the same crossing, so a single corrupted or lost marker moves no aligned link.
     - ``aligner_spec`` (slips by four either way right after the marker at total delays 46 to 59, slips
       out of range at 60 and 63, lone and lost-plus-flipped markers and slips undone on an aligned
       link); ``top_slip_readmit``; ``aligner``
