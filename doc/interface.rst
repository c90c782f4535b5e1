Seychelles-ROC interface specification
======================================

Seychelles-ROC takes 16 serial links, each delivering one 32-bit stub per bunch crossing as two 16-bit
words, aligns the links to one another, sends the four best stubs of every crossing to the trigger and
keeps 1,024 crossings of history. For every L1 accept it sends one zero-suppressed fragment on one of two
32-bit AXI4-Stream outputs. This document fixes what is seen at the pins and in the registers. The reference
model and every test are written from it.

Clocks and crossings
--------------------

The core runs on ``clk_core_i`` at 80 MHz. A bunch crossing is two core cycles, phase 0 and phase 1.
Each link has its own recovered clock ``rx_clk_i[n]`` at 80 MHz, frequency-locked to the core with an
unknown and constant phase. The receive side of link ``n`` runs on ``rx_clk_i[n]``. Everything else runs
on the core clock. I2C is oversampled in the core domain.

The crossing phase is taken from ``fcmd_strobe_i``, which is high for one core cycle per crossing and
marks phase 0. The timing unit keeps a flywheel that runs on when the strobe is missing.

.. list-table:: Strobe rules
   :header-rows: 1

   * - Case
     - Behaviour
   * - strobe in the expected phase-0 cycle
     - command byte sampled, crossing proceeds
   * - no strobe in the expected cycle
     - counted as missing, the crossing proceeds as idle, the flywheel keeps its phase
   * - strobe in a phase-1 cycle
     - counted as misplaced, its byte is ignored
   * - four consecutive crossings with a misplaced strobe and no strobe in phase 0
     - re-phase: the crossing in progress is stretched to three cycles so that the next phase 0 falls on
       the strobe. A crossing is never shortened.

After a core reset no crossing runs until the first strobe. That strobe sets the phase and its byte is
ignored. The first crossing, with crossing counter 0, starts two cycles after it as the flywheel runs, and
a missing strobe there is counted as the strobe rules give. A strobe one cycle late counts as both missing
and misplaced.

A re-phase moves the core against every link by one core cycle. After a re-phase every link FIFO is
restarted through its flush handshake and a realign-all is started, so the trigger latency is restored
to within one core cycle and every row keeps its place in time. Core crossing numbers count the
crossings that the flywheel runs, and a re-phase stretches one of them to three cycles. After ``k``
re-phases the row of a given core crossing number therefore holds the words of a link crossing ``k / 2``
later than before, rounded either way. Words are delivered as errored until the links are readmitted.

Core crossing ``w`` is the ``w``-th crossing that the flywheel runs after the strobe that set the phase,
counted from 0, and a crossing whose strobe is missing is counted like any other.
Every crossing number below refers to this count. The 12-bit crossing counter ``bx`` counts core
crossings modulo the orbit length. It is set to 0 in the crossing that carries a crossing-counter reset
and wraps from ``orbit - 1`` to 0.

Resets
------

Each clock domain has its own active-low reset pin. ``rst_core_ni`` resets the core domain and
``rx_rst_ni[n]`` resets only the receive side of link ``n``. A pin low asserts the reset of its domain at
once, and the domain is reset at every clock edge with the pin low, from the first edge on and at power-up
as well. An edge that comes sooner after the fall of the pin than the delay of the reset net can reset
part of the domain only, and the next edge resets all of it. The release is synchronized by two flops of
the domain's clock, so the first ordinary cycle follows the second clock edge with the pin high. While the
core reset is held every output is 0. "While it is held" below means from the first core edge with the pin
low. A reset pin must be held low for at least 32 cycles of its own clock.

.. list-table:: Reset of one domain alone
   :header-rows: 1

   * - Reset
     - Outcome
   * - core
     - All core state is cleared. While it is held, ``m_axis_tvalid_o``, ``m1_axis_tvalid_o``, every
       trigger slot valid bit,
       ``trig_strobe_o`` and ``throttle_o`` are low, ``i2c_sda_oe_o`` is low (SDA released) and fast
       commands are ignored. After release the configuration holds its reset values, every link FIFO is
       restarted through the flush handshake and a realign-all runs. The link receiver counters
       ``k`` = 0 to 4 and the latched statuses in ``LINK_LATCHED`` take only the events of words sampled
       at the pins from the first ordinary core cycle on. The events of words sampled earlier are dropped.
       The event counter is 0 and every row already in the latency buffer is stale (see `Stale rows`_).
       The coordinate tables keep their contents. ``COORD_ENABLE`` and ``COORD_STATUS`` are cleared, so
       every slot is raw, and the scrubber returns to table 0, entry 0, and drops a pending write-back,
       whose entry is found again at its next read. Both output FIFOs are emptied, without counting a
       dropped fragment, and ``OUTPUT_ENABLE`` returns to output 0 alone.
   * - rx ``n``
     - The receive side of link ``n`` is cleared. The core side sees a restart of link ``n`` only: its
       words are errored until the flush handshake completes and the FIFO refills, the link is declared
       out of sync, masked, and readmitted by the normal search when clean data returns. No other link
       is affected. The coordinate tables, their registers and the scrubber are not touched.
   * - rx ``n`` with its clock stopped
     - The receive side never acknowledges a flush, so link ``n`` stays masked and every other link
       runs normally.

The first cycle after the core reset is released is an ordinary cycle. An I2C start condition whose SDA
fall is seen in that cycle is served. No port accepts a transfer while the logic behind it is in reset.

Top-level ports
---------------

.. list-table::
   :header-rows: 1

   * - Port
     - Dir
     - Width
     - Domain
     - Description
   * - ``clk_core_i``
     - in
     - 1
     - core
     - core clock, 80 MHz
   * - ``rst_core_ni``
     - in
     - 1
     - async
     - core reset, active low
   * - ``rx_clk_i``
     - in
     - 16
     - rx n
     - recovered clock of link n (bit n)
   * - ``rx_rst_ni``
     - in
     - 16
     - async
     - receive-side reset of link n, active low
   * - ``rx_data_i``
     - in
     - 256
     - rx n
     - link word of link n in bits ``16n+15 : 16n``
   * - ``rx_dv_i``
     - in
     - 16
     - rx n
     - data valid of link n
   * - ``rx_er_i``
     - in
     - 16
     - rx n
     - receive error of link n
   * - ``rx_sd_i``
     - in
     - 16
     - rx n
     - signal detect of link n
   * - ``fcmd_i``
     - in
     - 8
     - core
     - fast-command byte, sampled with the strobe
   * - ``fcmd_strobe_i``
     - in
     - 1
     - core
     - one cycle per crossing, marks phase 0
   * - ``trig_frame_o``
     - out
     - 148
     - core
     - four trigger slots, slot ``i`` in bits ``37i+36 : 37i``, slot 0 best
   * - ``trig_strobe_o``
     - out
     - 1
     - core
     - high for one cycle when a new frame is presented; the frame holds until the next strobe
   * - ``m_axis_tdata_o``
     - out
     - 32
     - core
     - fragment word
   * - ``m_axis_tvalid_o``
     - out
     - 1
     - core
     - AXI4-Stream valid
   * - ``m_axis_tready_i``
     - in
     - 1
     - core
     - AXI4-Stream ready
   * - ``m_axis_tlast_o``
     - out
     - 1
     - core
     - high on the last trailer word (the CRC)
   * - ``m1_axis_tdata_o``
     - out
     - 32
     - core
     - fragment word of output 1
   * - ``m1_axis_tvalid_o``
     - out
     - 1
     - core
     - AXI4-Stream valid of output 1
   * - ``m1_axis_tready_i``
     - in
     - 1
     - core
     - AXI4-Stream ready of output 1
   * - ``m1_axis_tlast_o``
     - out
     - 1
     - core
     - high on the last trailer word of output 1
   * - ``throttle_o``
     - out
     - 1
     - core
     - descriptor queue above the high mark
   * - ``i2c_scl_i``
     - in
     - 1
     - async
     - I2C clock
   * - ``i2c_sda_i``
     - in
     - 1
     - async
     - I2C data in
   * - ``i2c_sda_oe_o``
     - out
     - 1
     - core
     - pull SDA low when high (open drain)
   * - ``i2c_addr_i``
     - in
     - 3
     - static
     - low bits of the I2C device address
   * - ``irq_o``
     - out
     - 1
     - core
     - high while any unmasked alarm bit is set

The ``m_axis`` ports are output 0 and the ``m1_axis`` ports output 1. Both follow the usual AXI4-Stream
rules. Once ``m_axis_tvalid_o`` is high it stays high with ``m_axis_tdata_o`` and ``m_axis_tlast_o``
unchanged until a cycle with ``m_axis_tready_i`` high, and the same holds for output 1. The one exception
is a flush of a disabled output (see `Output sharing`_), after which its valid falls without a handshake.
While a valid is low, the data and last pins of that output are 0. Each output can send one word in every
cycle.

Formats
-------

Link word and stub
~~~~~~~~~~~~~~~~~~

Each ``rx_clk_i`` cycle carries one 16-bit word. Bit 15 is the word-order marker, 1 in the first word of a
crossing and 0 in the second. Two words form a stub, first word in bits 31:16.

.. list-table:: Stub
   :header-rows: 1

   * - Bits
     - Field
   * - 31
     - order marker of the first word (1)
   * - 30
     - BC0 marker, set in the stub of link crossing 0 of the orbit
   * - 29:28
     - crossing LSBs, the two low bits of the sender's crossing number
   * - 27
     - stub valid
   * - 26:23
     - quality
   * - 22:16
     - payload bits 21:15
   * - 15
     - order marker of the second word (0)
   * - 14:0
     - payload bits 14:0

Payload bits 21:14 are the local position of the stub, an 8-bit value made of stub bits 22:16 (high)
and stub bit 14 (low). The position addresses the coordinate table of the link (see `Coordinate
conversion`_). The chip gives no other payload bit a meaning.

Link word status
~~~~~~~~~~~~~~~~

Every word is decoded from signal detect, data valid and receive error, following the latched-status
table of the reference document "Sector Processor Front FPGA Choice" (Table 8).

.. list-table::
   :header-rows: 1

   * - SD
     - RX_DV
     - RX_ER
     - Status
     - Counter and latched bit
   * - 0
     - any
     - any
     - loss of signal
     - 0
   * - 1
     - 0
     - 0
     - idle
     - 1
   * - 1
     - 0
     - 1
     - carrier extend
     - 2
   * - 1
     - 1
     - 1
     - error propagation
     - 3
   * - 1
     - 1
     - 0
     - normal
     - none

Counter 4 counts the stubs with an order error, once per stub, and counter 5 counts FIFO slips (see
`Counters`_). A non-data period is a word whose status is idle, carrier extend or loss of signal.

Aligned word
~~~~~~~~~~~~

The aligner delivers 34 bits per link and crossing: ``{status[1:0], stub[31:0]}``.

.. list-table::
   :header-rows: 1

   * - Status
     - Name
     - Meaning
   * - 0
     - empty
     - clean word with stub valid 0
   * - 1
     - valid
     - clean word with stub valid 1
   * - 2
     - errored
     - any check failed; the stub is carried as received
   * - 3
     - masked
     - link disabled, out of sync or not yet admitted; the stub is zero

Trigger slot and frame
~~~~~~~~~~~~~~~~~~~~~~

A slot is ``{valid, link[3:0], stub[31:0]}``, 37 bits. The frame holds four slots, slot 0 in bits 36:0.
In a slot with its valid bit set, stub bit 31 gives the format of the stub: 1 for a raw stub and 0 for a
converted one (see `Coordinate conversion`_).

A raw slot carries the stub as delivered in the aligned row, with bit 31 set to 1. A link word that
competes has passed the order check and already has bit 31 set, so only a pattern word can be changed by
this. A converted slot carries the following stub.

.. list-table:: Converted stub
   :header-rows: 1

   * - Bits
     - Field
   * - 31
     - 0
   * - 30
     - BC0 marker (stub bit 30)
   * - 29:26
     - quality (stub bits 26:23)
   * - 25:14
     - global angle read from the coordinate table of the link
   * - 13:0
     - payload bits 13:0 (stub bits 13:0)

The second order marker, the crossing LSBs, the stub valid bit and the position are not carried in a
converted stub.

Fast command
~~~~~~~~~~~~

A command is a 4-bit value ``{l1a, code[2:0]}`` sent as an extended Hamming (8,4) byte.

.. list-table:: Code bits
   :header-rows: 1

   * - Byte bit
     - 0
     - 1
     - 2
     - 3
     - 4
     - 5
     - 6
     - 7
   * - Content
     - p1
     - p2
     - d0
     - p3
     - d1
     - d2
     - d3 (l1a)
     - p0

Here ``p1 = d0^d1^d3``, ``p2 = d0^d2^d3``, ``p3 = d1^d2^d3`` and ``p0`` is the XOR of bits 6:0, so each
byte has even parity. ``d2:d0`` is the code. The syndrome ``{s3, s2, s1}`` is formed from the received
bits, with ``s1 = b0^b2^b4^b6``, ``s2 = b1^b2^b5^b6`` and ``s3 = b3^b4^b5^b6``, and names the position
(bit index plus one) of a single error in bits 6:0.

.. list-table:: Decoding
   :header-rows: 1

   * - Syndrome
     - Overall parity
     - Outcome
   * - 0
     - even
     - accepted
   * - nonzero
     - odd
     - single error corrected, counted, command executed
   * - 0
     - odd
     - error in p0, corrected, counted, command executed
   * - nonzero
     - even
     - double error, command dropped and counted

.. list-table:: Codes
   :header-rows: 1

   * - Code
     - Command
   * - 0
     - idle
   * - 1
     - BC0
   * - 2
     - crossing-counter reset
   * - 3
     - event-counter reset
   * - 4
     - Resync
   * - 5
     - test pulse
   * - 6, 7
     - unused: counted and ignored; the l1a bit of the byte is still executed

The l1a bit can be set with any code. When both act in one crossing, the coded command acts first and
the accept second. So an accept sharing a crossing with an event-counter reset or a Resync carries event
counter 0, and an accept sharing a crossing with a crossing-counter reset carries crossing counter 0.

The BC0 command is checked against the crossing counter. A BC0 in a crossing whose counter is not 0 is
counted and raises the BC0 alarm. BC0 does not move the counter.

A Resync resets the event counter, ends a run of lost events, restarts the search of every out-of-range
link (see `Alignment`_) and arms the shadow configuration (see `Configuration timing`_).

Fragment
~~~~~~~~

A fragment is the header, then for each crossing of the window one crossing word followed by one stub
word for each link that is valid or errored in that crossing, in ascending link order, then the
trailer.

.. list-table:: Fragment words
   :header-rows: 1

   * - Word
     - Bits
     - Content
   * - header 0
     - 31:28
     - 0xA
   * -
     - 27:24
     - window size N (1 to 8)
   * -
     - 23:0
     - event counter
   * - header 1
     - 31:16
     - error summary: bit n set if link n is errored in any crossing of the window
   * -
     - 15:12
     - 0
   * -
     - 11:0
     - crossing counter of the accept (0xFFF for a lost event)
   * - header 2
     - 31:16
     - link mask: bit n set if link n is masked in any crossing of the window
   * -
     - 15:8
     - flags
   * -
     - 7:0
     - stub count: valid and errored words in the window before truncation
   * - crossing word
     - 31:16
     - valid pattern
   * -
     - 15:0
     - error pattern
   * - stub word
     - 31:0
     - the stub as stored, errored stubs included
   * - trailer 0
     - 31:28
     - 0xE
   * -
     - 27:20
     - flags (as header 2, except bits 0 and 5)
   * -
     - 19:12
     - 0
   * -
     - 11:0
     - word count of the fragment, header to CRC word inclusive
   * - trailer 1
     - 31:0
     - CRC-32

In the crossing word, bit n of the valid pattern and bit n of the error pattern together give the link's
word in that crossing.

.. list-table::
   :header-rows: 1

   * - Valid bit
     - Error bit
     - Meaning
   * - 0
     - 0
     - empty or masked, no stub word
   * - 1
     - 0
     - valid, stub word follows
   * - 0
     - 1
     - errored, stub word follows
   * - 1
     - 1
     - valid or errored, dropped by truncation, no stub word

.. list-table:: Flags
   :header-rows: 1

   * - Bit
     - Name
     - Set when
   * - 0
     - truncated
     - stub words were dropped at the limit (in header 2, the stub count exceeds the limit)
   * - 1
     - lost
     - the accept found no window credit; the fragment has no crossing or stub words
   * - 2
     - descriptor error
     - both copies of the descriptor failed to decode
   * - 3
     - event mismatch
     - the descriptor's event counter differed from the builder's own count
   * - 4
     - stale
     - a row of the window was written before the last core reset or aligned-stream discontinuity
   * - 5
     - ring error
     - a word of the window failed to decode in the event buffer (trailer 0 only)
   * - 7:6
     - restart count
     - event-counter restarts before the accept, modulo 4 (see `Event counter`_)

The CRC is the IEEE 802.3 CRC-32 of every word of the fragment before the CRC word, with the bytes of
each word taken in the order bits 7:0, 15:8, 23:16, 31:24. It equals zlib's ``crc32(0, bytes, len)`` over
that byte sequence.

A lost-event fragment has five words: the three header words with the window size N in force at the
accept, crossing counter 0xFFF, error summary 0, link mask 0, stub count 0 and the lost flag, then the
trailer. A fragment whose descriptor could not be decoded has the same five-word form with the
descriptor-error flag set and the builder's own event counter in header 0.

Trigger path
------------

The selector ranks the 16 words of each aligned row by quality and fills the slots best first. Only words
with status valid compete. Equal qualities go to the lower link index. Slots without a word are all zero.
The frame of the row of core crossing ``w`` is presented with ``trig_strobe_o`` in the phase-1 cycle of
crossing ``w + 1``.

The trigger latency of the latest link, the link whose arrival sets the reference, is measured from the
``rx_clk_i[n]`` edge that samples the second word of one of its stubs to the core edge at which the frame
of that stub is presented. For every other link only its skew to the latest link is taken off: its
latency is measured in the same way, less its automatic delay minus the guard, in crossings. With the
guard and the global offset at 0 the latency is constant while the link stays aligned and is at most
eight core cycles (100 ns, four crossings) at every receive clock phase, for every read point the
receiver can choose, with the receive clock jitter included, and with coordinate conversion on or off.
The guard and the global offset add to it, a crossing each.

The budget below counts core cycles from the sampling receive clock edge for a link with a total delay
of 0. The crossing delay is the delay of the write pointer from its flop to the first synchronizer flop.
The receive clock phase is the time from the FIFO write plus the crossing delay to the next core edge,
more than 0 and up to one cycle. The read point and the wait for the row edge are fixed for each link when its FIFO starts
(see `Link receiver`_), so only the sum of the phase and the wait varies between links, and the total
lies above 5 and at most 7.48 cycles. A read point kept over a receiver start, or one chosen afresh from
samples that all landed late, can lie one cycle later than the budget. That happens only to a link
whose write pointer reaches its synchronizer within the jitter of a core edge, and the budget of such a
link ends no more than the jitter after 6.48 cycles. Its latency therefore stays within 7.48 cycles plus
the jitter, inside the bound of 8 cycles.

Every path between a receive clock and the core is constrained for layout as a data path of at most
6 ns (0.48 cycles) from its launching flop to its capturing flop, without clock latency, at both corners
(``make synth`` and ``make pnr UNIT=link_rx`` report them). This bounds the crossing delay of the budget
and also the FIFO storage into the read word, the write state and event counts into their synchronizers,
and the read pointer, read state, ``order_slip`` and ``PRBS_ENABLE`` into the receive side. The bits of a
Gray pointer or count therefore reach their synchronizer within 6 ns of one another, inside one cycle
of either clock. An entry's data reaches the read register within 6 ns of its write, and the entry is
read at least one cycle after its write pointer reaches the first synchronizer flop.

.. list-table:: Latency budget (core cycles from the sampling receive clock edge)
   :header-rows: 1

   * - Stage
     - Cycles
   * - status decode and word pairing from the pins, the entry is written into the FIFO at the
       sampling edge
     - 0
   * - crossing delay, at most 6 ns
     - 0 to 0.48
   * - receive clock phase, up to the first synchronizer flop of the write pointer
     - 0 to 1
   * - second synchronizer flop, after which the entry is seen written
     - 1
   * - read point: one cycle of margin for a late pointer sample, then the read into the word register
     - 2
   * - wait for the row edge, 0 when the link reads in phase 0 and 1 when it reads in phase 1
     - 0 or 1
   * - aligner: word checks, delays of 0 and 1 served from registers, pattern multiplexer and the
       output register of the row
     - 1
   * - selector with the coordinate table read and decode, and the frame output register
     - 1

``make link_rx`` measures the receiver's part, from the nominal sampling edge to the edge that loads
the row, at random phases and at every 10 ps within 100 ps either side of a core edge with 20 ps of
jitter on every receive clock edge. It lies between 4 and 6 cycles, widened by up to the jitter where a
sample moved by the jitter set the read point, and stays constant through receive resets and clock
stops, except in the two cases of `Link receiver`_ in which a start moves it by one crossing. The test
also holds the samples of restarts at the row edge on one side of the core edge, for twelve entries,
which must keep the latency, and for a whole start, which must choose afresh.

Coordinate conversion
~~~~~~~~~~~~~~~~~~~~~

Each link has a coordinate table of 256 entries, each holding a 12-bit global angle, which slow control
loads (see `Coordinate access`_). While bit ``n`` of ``COORD_ENABLE`` is set, a slot that carries the
word of link ``n`` carries it converted (see `Trigger slot and frame`_), with the angle of the entry that
the position of the stub addresses. The slots of the other links are raw. Conversion changes neither the
choice of links nor their order in the frame.

The tables are read at the row edge of crossing ``w``, the core edge that loads the row of ``w``. It ends
the cycle after the first cycle of ``w``, which is the last cycle of a normal crossing and the middle
cycle of a stretched one. At that edge each table takes the position of the word of its link as the word
enters the row, after pattern injection, so an injected pattern word is converted like a link word. In a
stretched crossing the entries stay on the macro outputs through the third cycle, because no table is
accessed at the end of it. In the first cycle of crossing ``w + 1`` the 16 entries are decoded while the
selector ranks the row, and the angle of each chosen link is placed in its slot. The frame is presented
in the phase-1 cycle of ``w + 1`` as without conversion, so conversion adds no latency. The enable is
taken with the row at the same edge, so the row of ``w`` is converted for the links whose
``COORD_ENABLE`` bit is set in crossing ``w``.

A single error in an entry is corrected on the trigger path and is not counted. An entry with a double
error gives its slot the angle 0xFFF, and the other slots and links are not affected. The angle 0xFFF is
reserved for this case. An entry loaded with 0xFFF gives the same slot, so it must not be used for a real
angle. The trigger path raises no ECC event, because table errors are counted by the scrubber alone
(see `Coordinate tables`_).

Only valid words compete, so the entries read for masked, errored and empty words are never used. The
latency buffer, the fragments and the spy keep the stubs as delivered, raw and with bit 31 unchanged.

The tables hold random bits after power-up (see `Coordinate tables`_). A table must be loaded before its
``COORD_ENABLE`` bit is set, because the slots of that link would otherwise carry random angles and the
scrubber would count and overwrite every entry that does not decode.

Pattern injection
~~~~~~~~~~~~~~~~~

Each link has a 256-word pattern memory. Playback is started by ``COMMAND`` bit 1, or by a test pulse
when ``PATTERN_CONTROL`` bit 9 is set, and stopped by ``COMMAND`` bit 2. If ``S`` is the crossing of the
test pulse, or the crossing in which the command takes effect, the row of crossing ``S + 2`` gets address
0, and playback steps one address per crossing up to the last address
(``PATTERN_CONTROL`` 7:0). It then stops, or starts again at 0 when bit 8 is set. While playback runs,
the aligned word of every link whose ``PATTERN_ENABLE`` bit is set is replaced by its pattern word, with
status valid when the stub valid bit is set and empty otherwise. A masked link is replaced in the same
way. A pattern word with a double error is delivered errored. The pattern word replaces the link word as
the aligner registers its output row, so injection adds no cycle, and the injected rows feed the selector,
the latency buffer and the spy.

A stop in crossing ``S`` lets the rows from ``S + 2`` on pass unchanged. A start and a stop in the same
crossing leave playback stopped. Lowering the last address to or below the address being played ends
the pass at the next step, after which playback stops, or starts again at address 0 when bit 8 is set.
Pattern ECC events count only words that replace a link word and words read back.
``READOUT_STATUS`` bit 10 is set while a start is pending or playback runs. A start is pending from the
crossing of its command or test pulse until its first row, and ``PATTERN_CONTROL`` bit 9 alone does not
make one pending. The pattern memories are not cleared by any reset.

PRBS mode
~~~~~~~~~

A link whose ``PRBS_ENABLE`` bit is set carries a PRBS-31 test sequence instead of stubs. The sequence is
``b(k) = b(k - 31) XOR b(k - 28)`` (polynomial ``x^31 + x^28 + 1`` of ITU-T O.150), not inverted. Its bits
are sent most significant bit first, so the 32 bits of a pair, bit 31 first, are 32 consecutive bits of
the sequence. The order markers of a PRBS word are random, so in PRBS mode the receiver keeps its word
phase, checks no order marker and never moves the phase. The link is masked in every aligned row,
takes no part in a realign-all or a readmission, and its absence changes no other link's data.

The checker of link ``n`` takes the pair that the link's FIFO delivers in each crossing. It keeps the last
31 bits received and predicts each bit of the pair from the bits received 31 and 28 places before it, in
this pair or the one before, so the result does not depend on where the receiver's pairing phase falls in
the sequence. A pair is errored when any bit differs from its prediction, when either word has a status
other than normal, when its FIFO parity failed, or when no pair is delivered in the crossing (FIFO
restart or slip). Order markers are not looked at. A pair that is not delivered leaves the history
unchanged, and every delivered pair enters it as received, errored or not. The first pair delivered after
the checker starts has no history and is errored, so a lock takes at least 17 pairs. A single wrong bit
at stream position ``s`` is mispredicted at ``s``, ``s + 28`` and ``s + 31``, which makes one or two
pairs errored.

.. list-table:: PRBS checker
   :header-rows: 1

   * - Event
     - Outcome
   * - 16 consecutive clean pairs while unlocked
     - locked from the 16th, ``PRBS_STATUS`` bit ``n`` set
   * - errored pair while locked
     - counter ``200 + n`` counts it, monitor event 32
   * - 4 consecutive errored pairs while locked
     - each of the four is counted as above, the checker is unlocked from the fourth, counter ``216 + n``
       counts a lock loss, monitor event 33
   * - errored pair while unlocked
     - not counted, the run of clean pairs starts again

The lock state changes and the counters count in the crossing in which the pair is delivered. Monitor events
32 and 33 count crossings, so several links hit in one crossing count once, and they are signalled in the
crossing after the one in which the pair is delivered. The lock state is
triplicated, and the history and the two counters are not.

A ``PRBS_ENABLE`` bit that takes effect in crossing ``S`` masks the link from the same row as a
``LINK_ENABLE`` clear taking effect in ``S``, and the checker takes the pair delivered in crossing ``S``
as its first, unlocked. A bit cleared in crossing ``S`` stops the checker, which checks no pair delivered
in ``S`` or later and is unlocked in ``S`` without counting a lock loss. The link is then handled like a
link enabled again: it stays masked and searches with the existing reference until it is readmitted by the
normal rules of `Alignment`_. A link that comes back from PRBS mode later than the reference stays masked
and out of range, like any late return. The counters keep their values across a mode change and are
cleared like every other counter.

Spy
~~~

The spy records 64 consecutive aligned words ``{status, stub}`` of one link, as delivered to the selector
and the latency buffer after pattern injection, in a 64-word SECDED memory (memory 5). ``COMMAND`` bit 5
arms it. The link, the trigger source and the pre-trigger depth ``P`` are taken from ``SPY_CONTROL`` as
in force in the crossing ``S`` in which the arm command takes effect, so a later write of
``SPY_CONTROL`` acts at the next arm. The row of crossing ``S + 2`` is the first row written, and every
row after it is written in turn.

.. list-table:: Trigger sources
   :header-rows: 1

   * - Value
     - Trigger row
   * - 0
     - the row of crossing ``X + 2``, ``X`` being the crossing in which ``COMMAND`` bit 6 takes effect
   * - 1
     - the row of crossing ``T + 2`` for an L1 accept decoded in crossing ``T``
   * - 2
     - a row in which the word of any link with status valid or empty has the BC0 marker (stub bit 30)
       set
   * - 3
     - a row in which the selected link's word is errored
   * - 4
     - the row whose word of the selected link declares it out of sync (see `Alignment`_)
   * - 5 to 7
     - never

A word with status valid or empty has passed the BC0 position check, so source 2 finds the row at aligned
crossing 0 whenever an aligned link delivers a clean word there. A pattern word with bit 30 set also
triggers it.

The first trigger row ``t`` that is written while the spy is armed and has at least ``P`` rows written
before it since the arm is taken. A trigger row with fewer rows before it is ignored, and so is a
trigger command or an accept whose row is not written while armed. The spy then writes the rows up to
``t + 63 - P`` and holds the rows ``t - P`` to ``t + 63 - P``: word address 0 is row ``t - P``, address
``P`` is the trigger row and address 63 is the last row. Later trigger rows are ignored until the next
arm. An arm command while armed, triggered or done starts a new capture and discards the old one.

``SPY_STATUS`` changes only between crossings, and a value given for a crossing holds in all its cycles.

.. list-table:: Spy status, arm taking effect in crossing ``S``, trigger row ``t``
   :header-rows: 1

   * - Crossings
     - ``SPY_STATUS``
   * - ``S + 1`` to ``t + 1``
     - armed, bits 27:16 are 0
   * - ``t + 2`` to ``t + 64 - P``
     - triggered, bits 27:16 hold ``bx`` of the trigger row (none when ``P`` is 63)
   * - from ``t + 65 - P`` until the crossing of the next arm or a core reset
     - done, bits 27:16 hold ``bx`` of the trigger row

A core reset leaves the spy idle (all status bits 0), and the spy memory is not cleared by any reset.

Writing ``SPY_ADDR`` reads the word at its address. With bit 31 set, every read of ``SPY_DATA`` moves the
address to the next word (63 wraps to 0) and reads that word. The address moves when the first byte of
``SPY_DATA`` is sent, and the next word is in ``SPY_DATA`` five core cycles later. A read is answered from
``SPY_STATUS`` as it is in the crossing in which the read is made. When it shows done, the stored word is
returned, corrected when it has a single error, and its status goes to ``SPY_ADDR`` bits 17:16. A word
with a double error is returned as stored, with ``SPY_ADDR`` bit 30 set. Both are counted as memory 5 ECC
events. Otherwise the memory is not touched: ``SPY_DATA`` reads 0, bits 17:16 read 0, ``SPY_ADDR`` bit 29
is set, and the capture goes on undisturbed. The memory is read only once a capture is done, so a read
never delays a capture write.

Link receiver
-------------

Pairing uses a free-running word phase. The first word with normal status after a non-data period sets
the phase from its order marker. Otherwise the phase moves only after ``order_slip`` (``RX_CONTROL``)
consecutive crossings in which both order markers are wrong. A stub with one or both markers wrong is
flagged as an order error.

Each stub is written with its two word statuses, its order check and a parity bit into an 8-entry
asynchronous FIFO. Status decode and pairing work on the pins, and a stub is written at the receive
clock edge that samples its second word, with the first word held from an earlier edge. A status event
is counted one receive clock cycle after the edge that samples its word. An order error is an event of
the second word of its stub and is counted in the same way. Every start of the FIFO (core reset, rx
reset, overflow, underflow, a re-phase, a word-phase move) goes through a flush request from the core and
an acknowledge from the receive side. From the flush request until the first entry is read, the link's
words are delivered errored with the restart flag.
Entries already read from the FIFO before the flush request still travel through the delay line, so the
words sampled at the pins up to the end of the crossing in which a restart begins can reach the rows as
sent, errored or masked. Later words are never delivered as sent before the link is readmitted.
An overflow is a slip, and an underflow is one under the rule below. A slip is counted, reported to the
aligner and restarts the FIFO.

The core side reads one entry in every crossing, in a core cycle of the crossing that it chooses when the
FIFO starts, and holds the word for the aligner until the cycle after xing. After the acknowledge it
follows the write pointer and notes, for each new entry, the crossing phase of the cycle in which the
synchronized pointer first shows it, normally for eight entries. When the receive clock edge is close to
a core edge, a pointer sample lands one cycle late now and then. Two entries shown one cycle apart end on
a sample that was not late, and two entries shown three cycles apart start on one, which gives the early
phase, the phase in which an entry shows without a late sample. When all the entries noted show in one
phase, that phase is taken as the early phase. A read point chosen afresh is the cycle after the early
phase, so an entry is read one cycle after it is seen, or in the cycle in which it is seen after a late
sample.

One late sample therefore never moves the read point and is neither a slip nor a restart. An underflow
is an empty FIFO at the read point. It counts as a slip unless the receive side is seen leaving its
running state in the cycle after it, as at a receive reset, because that change can be sampled one cycle
late. A receive clock that stops leaves the receive side running, so the underflow that follows counts as
one slip. An overflow is a level above four at the read point, or a full FIFO seen by the receive side.

A start after a core reset or a re-phase chooses the read point afresh. A later start whose samples saw
entries in both phases keeps the read point of the link, unless the samples of the last choice also saw
both phases and gave the other early phase, which shows that the receive clock has moved. Every other
start chooses afresh. A link whose receive clock edge lies away from the core edges therefore gets the
same read point at every start, a changed receive clock phase gets a fresh one, and a link whose receive
clock edge lies close to a core edge and has not moved returns its words to the same rows. The kept read
point lies one cycle after the new early phase, or two cycles when the new early phase is the kept read
phase.

Only when the early phase is 1 do the read points one and two cycles after it load different rows. Close
to such an edge every sample of a start can land late, or every one early, and the entries then show
like those of a link away from the core edges. A start of a link whose last choice saw both phases with
an early phase of 1 therefore goes on noting entries when the first eight show in one phase, up to the
32nd entry, and chooses at the first entry that gives the early phase. Such a start takes up to 24
crossings longer. The words of a link that has not moved can still move by one row in two cases: all
32 entries show in one phase, or the last choice saw one phase only and the eight entries of the start
all show in the other.

Order markers are checked only on words with normal status, and an error-propagation word does not end a
non-data period. When the slip threshold is reached, the word that completes it (order marker 1) opens the
next pair. A move of the word phase restarts the FIFO whenever the receive side is writing entries,
during a start too. A move during the flush handshake restarts nothing and sets the pairing of the first
entries. Before the first phase setting after a receive reset the pairing may be either one, so that
setting may restart the FIFO. Only an underflow or overflow counts as a FIFO slip; an rx reset, a
word-phase move or a restart requested by the core restarts the FIFO without counting. A latched status
bit stays set when a new event meets its clear in the same cycle, whereas a counter cleared in the cycle
of an increment reads 0.

``order_slip`` and the link's ``PRBS_ENABLE`` bit reach the receive side through two synchronizer flops
and are taken when the same value is seen in two consecutive receive clock cycles. In PRBS mode the
receiver checks no order marker and neither sets nor moves the word phase, and its entries go through
the FIFO with their statuses as usual.

Alignment
---------

The aligner keeps an arrival counter that counts core crossings modulo the orbit length. The arrival of
link ``n``, ``p(n)``, is the counter value in the crossing in which a word of link ``n`` with the BC0
marker set enters the delay line.

A realign-all runs after every core reset, on the realign command bit and after a re-phase. It waits until
every enabled link is locked (words with normal status and its FIFO running) or until ``align_timeout``
crossings have passed. A timeout is shown in ``ALIGN_STATUS`` and raises the timeout alarm, and the links
not locked are left masked. It then confirms one arrival per locked link (see `Realign-all timing`_). The
reference ``R`` is found as follows.

1. For each locked link ``i``, its span contains every locked link ``j`` with
   ``(p(j) - p(i)) mod orbit`` below 64.
2. The span with the most links is taken. Among equal counts, the span of the lowest link index wins.
3. ``R = (p(i) + m + g) mod orbit``, where ``m`` is the largest ``(p(j) - p(i)) mod orbit`` in the span
   and ``g`` is the guard (``ALIGN_CONTROL``, 0 to 3) in force in the crossing in which the realign-all
   starts. The realign-all after a core reset takes the reset value 0.

Each link in the span gets the automatic delay ``(R - p(n)) mod orbit``, which lies between ``g`` and
``63 + g``, and the total delay of that plus the global offset. Links outside the span stay masked and are
reported out of range, without a count by monitor event 31. The latest link of the span gets the guard
as its automatic delay, so the guard
adds ``g`` crossings to the trigger latency of every link. In return a link that comes back up to ``g``
crossings later than before can be realigned without moving the reference. With the reset value of 0 a
link that comes back later than the reference stays masked and out of range until the next realign-all,
because admitting it would move every other link. A link whose transmitter timing has not changed comes
back at the same arrival (see `Link receiver`_), so a loss of lock alone never needs the guard. Alignment
needs an orbit of at least 128 crossings.

After alignment every word leaving the delay line is checked.

.. list-table:: Word checks (any failure makes the word errored)
   :header-rows: 1

   * - Check
     - Failure
   * - receiver status
     - either word not normal
   * - order
     - an order marker wrong
   * - parity
     - FIFO entry parity wrong
   * - FIFO
     - restart or slip in progress
   * - crossing LSBs
     - stub bits 29:28 differ from the aligned crossing counter's two low bits
   * - BC0 position
     - marker set at an aligned crossing other than 0, or clear at aligned crossing 0

The aligned crossing counter is 0 in the crossing in which the delay line delivers the BC0 words of the
aligned links.

.. list-table:: Out of sync
   :header-rows: 1

   * - Cause
     - When
   * - receiver slip or FIFO restart
     - at once
   * - in one orbit, the marker missing at aligned crossing 0 and present at exactly one other crossing
       (an orbit whose crossing 0 came before the link was admitted is not judged)
     - at that orbit's end
   * - ``err_consecutive`` consecutive errored crossings
     - at the last of them
   * - ``err_in_span`` errored crossings within one block of 64 crossings (blocks start at aligned
       crossing 0 and every 64 crossings after it)
     - at the crossing that reaches the count
   * - the word entering the delay line confirms an arrival of the search (see below) that gives a
       delay other than the link's, or one out of range
     - at once

The word that makes a link out of sync is delivered errored. From the next crossing the link is masked.
A receiver slip or restart acts when its flagged word enters the delay line, so the word leaving the delay
line in that crossing is delivered errored, the link is masked from the next crossing, and the flagged word
and the words behind it are never delivered. With a total delay of 0 the word leaving is the flagged word
itself, delivered errored.
Isolated errors, such as corrupted words at 1e-3, reach neither count. A transmitter slip by a multiple
of four crossings keeps the crossing LSBs matching, so only the words that carry a marker or lack it at
aligned crossing 0 are flagged until the search confirms the new timing.

A masked link searches again using the reference it already has. The search follows the words that
enter the link's delay line, one a crossing, in every crossing and whatever the link's state. It keeps a
run, the arrival of the link within that run, and whether that arrival is confirmed.

A word passes the status tests when both of its word statuses are normal and it has no order error, no
FIFO parity error and no restart or slip flag. A word that carries the marker is readable when it passes
the status tests and has LSBs 00. Any other word is readable when it passes the status tests and, while
the run holds an arrival, has the crossing LSBs that the run expects.

Without an arrival, the first readable word of the run that carries the marker gives the arrival, the
arrival counter of its crossing. The crossing whose arrival counter equals the arrival is its marker
crossing, once an orbit. From the crossing that gives the arrival on, the run expects LSBs 00 in every
marker crossing and the LSBs of the crossing before plus one in every other crossing.

In a marker crossing a readable word with the marker confirms the arrival. A word that passes the status
tests and lacks the marker, whatever its LSBs, takes the confirmation away. If exactly one readable word
with the marker entered after the last marker crossing that confirmed or took away, or after the crossing
that gave the arrival, the arrival counter of that word's crossing becomes the arrival, unconfirmed.
Otherwise the arrival stays, unconfirmed. Any other word in a marker crossing changes nothing, and the
markers since the last marker crossing that confirmed or took away go on counting. An arrival counts as
confirmed from the crossing after the one that confirms it. It is therefore confirmed only when its marker
has entered again in the same crossing of a later orbit of its run, the next orbit when no marker is
lost. A single corrupted marker never gives a confirmed arrival, because its crossing carries no marker an
orbit later, and a lost marker delays the confirmation by one orbit.

A word is errored for the search when it is not readable, and, while the run holds an arrival, when it
carries the marker outside the marker crossing or lacks it in the marker crossing. A run ends with a word
that carries the restart or slip flag, and with the errored word that makes ``err_consecutive``
consecutive errored words or ``err_in_span`` errored words within one block of 64 crossings. The
thresholds are those of the out-of-sync rule, and the blocks start where the arrival counter is a
multiple of 64. Isolated errors, such as corrupted words at 1e-3, therefore end no run and leave its
arrival as it is. A transmitter slip that moves the crossing LSBs makes every word errored until the run
ends, and one by a multiple of four crossings moves the marker, which the next marker crossing finds. The
word after the end starts a new run, with no arrival and no errored words.

While a link is masked, and in the crossing in which it is declared out of sync, its delay follows its
arrival, ``(R - p(n)) mod orbit`` plus the global offset, so no other link's delay changes. A masked link
is judged only on a confirmed arrival, and never in a crossing whose entering word is errored for the
search. The link is readmitted when its automatic delay is between 0 and ``63 + g``, with the guard of
the last realign-all, and its delay has followed the confirmed arrival since the crossing before. The
first row with the link is the row after the crossing of its readmission, which is the crossing after the
marker crossing that confirms the arrival. A link with clean words from crossing ``s`` on is readmitted no
later than crossing ``s + 2 * orbit`` when ``s`` is the start of clean data, the first word of a run, or
the crossing after the last corrupted word, if the corrupted words leave the transmitter timing unchanged
and come singly, at most one in an orbit. Isolated errors away from the marker crossings do not delay it.
After a change of the transmitter timing the arrival of the new timing is confirmed one orbit after its
first marker. On an aligned link the word that confirms it, in crossing ``C``, declares the link out of
sync when the new arrival gives a delay other than the link's, and the delay follows the new arrival in
that crossing, so the link is readmitted in crossing ``C + 1``, as a masked link would be. A slip by a
multiple of four crossings, whose words are clean from crossing ``s`` on, is therefore readmitted no later
than crossing ``s + 2 * orbit``, whatever the link's total delay and the direction of the slip.

A link whose confirmed arrival gives a delay out of range is found out of range. It stays masked, reports
it in ``LINK_OUT_OF_RANGE`` and ``LINK_STATUS``, and is counted by monitor event 31 in the crossing in
which it is found. It stays so while its arrival stays confirmed. It shows masked and searches again from the crossing whose word takes the
confirmation away or ends its run, as it shows out of range from the crossing in which it is found, and
when a Resync or a realign-all acts. A search that
finds it out of range again counts again.

A Resync in crossing ``R`` acts in crossing ``R + 1`` on every link that is out of range when that
crossing begins. Such a link shows masked from crossing ``R + 1``, its run and its arrival are dropped,
its new run starts with the word that enters the delay line in ``R + 2``, and only a marker entering in
``R + 2`` or later gives the arrival. A Resync leaves every other link as it is, so a masked link keeps
its run and its arrival, and a readmission or an out-of-range verdict taken in crossing ``R + 1`` stands.
A disabled link is masked and takes no part in alignment. A
link in PRBS mode is masked in the same way and shows state 3 in ``LINK_STATUS`` (see `PRBS mode`_).

The following details complete the rules above.

* A change of the orbit length, like one of the global offset, takes effect through the shadow registers,
  and an orbit change also starts a realign-all in the crossing ``A`` in which it takes effect (see
  `Realign-all timing`_). Every enabled link is masked from the row of ``A + 1`` until the realign-all
  admits it.
* The row of ``A`` is delivered through the old delays and counts entirely in the old orbit. Its aligned
  crossing number is that of the row of ``A - 1`` plus one, modulo the old orbit length, even when the
  number is at or beyond the new length, and its crossing LSB and BC0 position checks use that number.
  No link is declared out of sync in the row of ``A``, so an orbit whose last crossing falls in that row
  is not judged by the marker rule. This holds wherever ``A`` falls, at the last crossing of the old or
  the new orbit and at the crossings before it included.
* The crossing counter ``bx`` of crossing ``A`` also counts in the old orbit, and the step to crossing
  ``A + 1`` is the first to use the new length: ``bx`` is 0 in crossing ``A + 1`` when its value in
  ``A`` is at or above the new length minus 1.
* A realign-all that records no arrival at all returns to waiting for lock.
* Lock is judged no earlier than 8 crossings into the wait, and the measurement of a realign-all ends no
  earlier than crossing 127 after the core reset.
* The run and the arrival of every link are followed at the delay-line input all the time, so a link whose
  input kept its timing can be readmitted soon after it was declared out of sync.
* The aligner's counter 3 counts markers seen at a wrong crossing. A missing marker is counted as an
  errored word only. Links admitted by a realign-all are not counted as readmissions.
* The monitor events for delay-line ECC and out-of-sync declarations count crossings, so several links
  hit in one crossing count once.

Realign-all timing
~~~~~~~~~~~~~~~~~~

A realign-all starts in crossing ``S`` when its ``COMMAND`` bit or a new orbit length takes effect in
``S``, and in the crossing after a stretched crossing for a re-phase. The first realign-all after a core
reset behaves as one started in crossing -1. Every enabled link is masked from the row of ``S + 1``, and
the row of ``S`` is delivered through the old delays and declares no link out of sync. A realign-all
that starts while another runs restarts it.

The wait for lock counts crossings, and in crossing ``S + k`` its count is ``k - 1``. In every crossing
from ``S + 9`` on, that is with a count of 8 or more, the wait ends when every enabled link is locked in
that crossing. Otherwise it ends with a timeout in the first crossing whose count is at least
``ALIGN_TIMEOUT`` as in force in that crossing, so a value ``T`` of 8 or more times out in crossing
``S + T + 1`` and smaller values act as 8. The count stops at 65,535, so 0xFFFF times out in crossing
``S + 65536``. A link is locked in a crossing when its FIFO runs and the word it delivers in that
crossing, the one entering its delay line, has both word statuses normal. A link whose FIFO is being
restarted is not locked. The crossing in which the wait ends is called ``E`` below. The timeout bit of
``ALIGN_STATUS``, the alarm and monitor event 29 belong to crossing ``E``. The links locked in ``E`` and
enabled take part, and every other link stays masked.

The measurement starts a new run of every link in crossing ``E``, with the word that enters the delay line
in ``E`` as its first word, so only a marker entering in ``E`` or later gives an arrival, and arrivals
are confirmed by the rules of `Alignment`_. The arrival counter holds ``w mod orbit`` in
crossing ``w`` after a core reset. With a new orbit length taking effect in crossing ``A``, the step from
crossing ``A + 1`` to ``A + 2`` is the first to use it, and a count at or above the new length minus 1
goes to 0 at that step. The measurement ends in the first crossing ``M`` after ``E``, and no earlier than
crossing 127 after the core reset, in which every link that takes part and is still enabled has an
arrival confirmed in a crossing before ``M``, or in crossing ``E + 2 * orbit + 2`` if that comes first.
A link whose words from ``E`` on are clean, apart from isolated errors away from its first two marker
crossings, is confirmed by crossing ``E + 2 * orbit - 1``. An error in one of those two crossings, or a
run that ends, can keep the measurement to its limit. Each link gives the arrival that it holds at the
start of ``M``. No marker entering in crossing ``M`` gives an arrival or becomes the arrival, and when the
measurement ends with a confirmed arrival, none entering in crossings ``M + 1`` to ``M + 20`` does either,
on any link. A marker crossing
without the marker in that time leaves the arrival as it is, unconfirmed, and a readable marker outside
the marker crossing in that time stops the next marker crossing from taking another arrival. If no arrival is confirmed, a new wait starts as if
the realign-all had started in crossing ``M``. Otherwise the reference is formed from the confirmed
arrivals, and the links in the span are admitted in crossing ``M + 20``, except a link whose arrival
loses its confirmation, or whose run ends, in a crossing before ``M + 20``. A link outside the span whose
arrival stays confirmed in the same way is out of range, unless the word entering in ``M + 20`` is
errored for the search. A link that gave no confirmed arrival at ``M``, and a link whose arrival lost its
confirmation, stay masked and search with the new reference by the rules above from crossing ``M + 21``.
``ALIGN_STATUS`` shows done from crossing ``M + 20``, and the row of ``M + 21`` is
the first row with the admitted links and the first row counted after the discontinuity (see
`Stale rows`_).

Readout
-------

Windows
~~~~~~~

The latency buffer writes the aligned row of core crossing ``w`` (after pattern injection) once and reads
it once, in crossing ``w + D``. An accept in crossing ``T`` opens a window of the ``N`` rows read in
crossings ``T + K`` to ``T + K + N - 1``, so it holds the rows of crossings ``T + K - D`` to
``T + K - D + N - 1``. ``K`` is 2. ``D`` and ``N`` are the active values of ``LATENCY_DEPTH`` and
``WINDOW_SIZE``.

Up to eight windows are open at once. A row inside one or more windows is written once into the 512-row
ring and each window is a start address and a row count. Each window collects its error summary, link
mask and stub count, the crossing counter and event counter of its accept.

Credits and runs
~~~~~~~~~~~~~~~~

The descriptor queue has 64 entries: 60 window credits and 4 run entries. A window takes a credit at
its accept and returns it when the last word of its fragment is accepted at its output port. A run entry
is returned when the last word of the run's last fragment is accepted, and a run of no events returns its
entry when the builder takes its descriptor. A fragment whose descriptor failed to decode returns the
credit or run entry of its queue entry in the same way. A fragment whose last word is accepted in any
cycle of crossing ``X`` returns in crossing ``X``, and a flush returns in the crossing of the cycle in
which it acts (see `Output sharing`_). An accept that finds no credit still
takes an event counter and joins the current run of lost events, or starts one.

A run ends when an event-counter reset or a Resync arrives, or when a credit frees while at least two run
entries are free. While only one run entry is free, a freed credit does not end the run, so a plain
overload never takes the last run entry. The ended run is written into a run entry at the later of the
crossing in which it ends and the crossing in which a window opened by its first accept would have
closed (``T + K + N - 1``). No window closes in that crossing, so descriptors are written once, in accept
order, at most one per crossing.

More exactly, an open run ends in the first crossing that has a free credit while at least two run entries
are free, counting the entries owed to ended runs that are not yet written. While a run is open every accept
joins it, even if a credit has become free, so descriptors stay in accept order. A credit or run entry
returned in a crossing can be used by the accept and the run decision of that crossing. An open or waiting
run, and a run in the crossing in which it is written, count as pending for the shadow configuration. If
both copies of a descriptor fail, the credit or run entry it held is still returned, because the kind of
every entry is also kept in triplicated flops.

If a reset arrives while no run entry is free, the run cannot end and continues through the reset. This
needs at least two resets while the output is stalled with every credit taken. Its fragments are all
flagged lost, and the event counters of those accepted after the reset continue the run's count instead of
restarting at 0. The first fragment after the run carries the restarted count without the event-mismatch
flag.

A run holds at most 16,777,215 events. A run that reaches that count ends as it would at a reset. If no
run entry is free it stays open, and its further accepts are counted as lost but produce no fragment. The
next fragment after such a run has the event-mismatch flag set, unless a reset restarted the count.

``throttle_o`` is set when the number of descriptor entries in use (credits taken plus run entries
taken) reaches ``throttle_high`` and cleared when it falls to ``throttle_low``. With ``throttle_high`` at
or below ``throttle_low``, a count that meets both marks sets it.

Truncation
~~~~~~~~~~

The stub words of a fragment stop at ``trunc_limit`` (1 to 128). The crossing words are still sent for
every crossing, and mark each dropped word with both pattern bits set. The truncated flag is set in header
2 and trailer 0, and the word count and CRC describe what was sent. A fragment uses the limit in force in
the crossing of its accept, even when it is built after a later write to ``TRUNC_LIMIT``. The truncation
counter and alarm follow the flag in trailer 0.

Stale rows
~~~~~~~~~~

The latency buffer counts the rows written since the last core reset or aligned-stream discontinuity
(the end of a realign-all, or the application of a new global offset or orbit length). A row read before ``D`` rows
have been written since then is stale: every link word of it is delivered errored with a zero stub, and a
window containing it sets the stale flag. The count includes the row being written in the crossing, the
first row after a discontinuity counts as row 1, and a core reset sets the count to 0. The row of crossing
``w`` is written in crossing ``w + 1``, so the rows read stale are exactly those of the crossings before the
first row counted. A stale row raises no ECC event.

Event counter
~~~~~~~~~~~~~

The 24-bit event counter counts accepts, lost ones included, and starts at 0 after a core reset, an
event-counter reset or a Resync. The builder keeps its own count and compares it with each descriptor.
A mismatch sets the flag, counts, and the builder takes the descriptor's value.

A 2-bit restart count counts event-counter resets and Resyncs modulo 4 and is 0 after a core reset. It
steps in the cycle in which the event counter is set to 0, so an accept that shares a crossing with
either command carries the new count with event counter 0. Each accept takes the count with its event
counter, and its fragment carries it in flag bits 7:6 of header 2 and trailer 0. The fragments of a run
carry the count of the run's first accept, also when the run continues through a reset and its event
counters continue the run's count. A fragment whose descriptor failed to decode carries the count of the
fragment before it.

Output sharing
~~~~~~~~~~~~~~

The builder passes each fragment whole to one of two outputs. Each output has a FIFO of 512 words and
drives its own AXI4-Stream port. Every fragment leaves on exactly one output, and each output sends its
fragments in accept order. A fragment's credit or run entry is returned when its last word is accepted at
its port, so ``throttle_o`` counts the fragments waiting in both FIFOs too.

``OUTPUT_ENABLE`` selects the outputs that can take new fragments. Its reset value enables output 0 alone,
so a chip that is never configured sends every fragment on output 0, a few cycles later than the builder
makes it.

The output of a fragment is chosen in the cycle in which the builder offers its first word. An output is
eligible in that cycle when all of these hold:

- its ``OUTPUT_ENABLE`` bit is set;
- it holds at most 371 words, so 141 more words (the largest fragment) fit in its 512;
- it holds fewer than 16 window credits;
- it holds no fragment that returns a run entry.

The words an output holds are those written into its FIFO and not yet accepted at its port. The credits
and run entries it holds are those of its fragments whose first word it has taken and whose last word has
not been accepted. Each count is taken as it stands at the start of the cycle. Of two eligible outputs
the one holding fewer words is chosen, and with equal counts the one not chosen for the fragment before.
After a core reset output 1 counts as chosen last. If neither output is eligible the first word waits,
and the builder with it. Once a fragment has started, every word of it is taken in the cycle it is
offered, so the builder never waits inside a fragment. An output whose ready stays low therefore
strands at most 16 credits and at most one run entry, and at low load fragments alternate between the
outputs.

A word taken from the builder in cycle ``c`` is presented at an empty output's port in cycle ``c + 4``.
With ready held high an output sends one word in every cycle.

.. list-table:: Events of the outputs
   :header-rows: 1

   * - Event
     - Outcome
   * - ``OUTPUT_ENABLE`` written, taking effect in crossing ``S``
     - Assignments from the first cycle of ``S`` use the new bits. A fragment already started finishes on
       its output, and a disabled output still sends every word it holds. With both bits clear, new
       fragments wait as for a stalled output.
   * - flush of output ``n`` (``COMMAND`` bit ``7 + n``), taking effect in crossing ``S``
     - Ignored if bit ``n`` of ``OUTPUT_ENABLE`` is set in the first cycle of ``S``. Otherwise it is
       pending from the second cycle of ``S``, and acts in the first cycle from then on in which the
       builder is not writing a fragment to output ``n``. It is dropped if bit ``n`` is set again
       before it acts, including in the cycle in which it would act.
   * - flush acting in cycle ``f``
     - A word accepted at the port in cycle ``f`` leaves normally. Every other word of the output is
       dropped, ``m_axis_tvalid_o`` (or ``m1_axis_tvalid_o``) is low from cycle ``f + 1`` without a
       handshake, every credit and run entry the output still holds is returned in cycle ``f``, and the
       fragments whose last word had not been accepted are added to its dropped counter. A fragment
       partly sent counts as dropped. Nothing else drops a fragment.
   * - last word of a fragment accepted at a port in cycle ``c``
     - Its credit or run entry is returned in cycle ``c``, and both outputs can return in one cycle. The
       fragment counter of the output counts it.
   * - core reset
     - Both FIFOs are emptied and both valids are low from the first core edge with the reset asserted.
       Nothing is counted as dropped, because the event buffers and their credits are reset too.

Each FIFO word holds the fragment word under SECDED (32 data bits and 7 check bits, Hsiao columns as for
every memory) and a 9-bit framing field. The framing field is one of four code words, kept encoded up to
the port register, where ``m_axis_tlast_o`` and the return are decoded from it.

.. list-table:: Framing code words
   :header-rows: 1

   * - Bits 8:0
     - Meaning
   * - 0b000000000
     - not the last word
   * - 0b111111000
     - last word, returns a window credit
   * - 0b000111111
     - last word, returns a run entry
   * - 0b111000111
     - last word, returns nothing (a fragment of a run other than its last)

Any two code words differ in six bits. A field within two bits of a code word is corrected to it and
counted as corrected (monitor event 38). A field that is three or more bits from every code word is
counted as uncorrectable (monitor event 39) and taken as the last word returning nothing, so the credit
of its fragment stays held by the output until a flush or a core reset, and a credit is never returned
twice. Such a word also counts as a last word in the fragment counter of its output and in monitor
event 19. The fragments that a flush adds to the dropped counter are counted as those the output has
taken, less the words accepted at its port as last words, where the count steps down no further than 0
and a flush or a core reset sets it to 0. A flush after such a word, with the rest of its fragment
still held, therefore counts one dropped fragment fewer. A data single error is corrected and counted
(monitor event 36). A data double error is counted (monitor event 37) and the word is sent as read, so
the fragment's CRC, computed before the FIFO, fails at the receiver. Each of these events is counted once in a cycle in which a word with that error is
accepted at either port, and raises alarm bit 1 or 2. A word dropped by a flush is not counted.

Because the two outputs carry alternate fragments, the receiver merges them by the restart count and the
event counter in header 0 and header 2. It keeps the restart count ``E`` of the last fragment it passed
on, 0 after a core reset. Of the two fragments at the heads of the streams it passes on first the one
with the smaller ``((count - E) mod 4, event counter)``. When one stream is empty it waits for a
fragment there, or for the chip to report that the other output holds nothing (``OUTPUT_STATUS``). The
rule gives accept order as long as no fragment waiting at the head of a stream is four or more restarts
ahead of the last fragment passed on, which needs four event-counter resets or Resyncs while one output
holds a fragment.

Memories and protection
-----------------------

Every RAM word is SECDED protected with a Hsiao code. Check-bit column ``i`` is the ``i``-th value of
the check width that has three set bits, in ascending order, then those with five, then seven. Reads
correct single errors and count them. A double error makes the affected link word errored, or the
affected pattern word errored, and is counted. The descriptor queue keeps two copies in separate macros.
The builder uses a copy that decodes and sets the descriptor-error flag only when both fail. The raw code
words that the delay lines, the pattern memory, the latency buffer, the row ring and the output slot of the
descriptor queue hold in registers between the read and the decode are protected in the same way. An
error in them is corrected like one in the memory, and counted when the decode that counts the memory's
events sees it. The coordinate tables follow rules of their own, given in `Coordinate tables`_.

Each memory has its own pair of monitor events, corrected and uncorrectable (see `Counters`_). An event is
counted once per unit of the table below, however many words of that unit have errors. A unit with both a
single and a double error counts once in each event.

.. list-table:: ECC events
   :header-rows: 1

   * - Memory
     - Counted once per
     - Words included
   * - 0 delay lines
     - crossing
     - the word of each aligned link read for the row from its delay line. Words with a total delay of 0
       or 1 come from registers, and words of masked links are not included.
   * - 1 pattern
     - injected row, and word read back
     - the words that replace a link word in the row (``PATTERN_ENABLE`` set), and each word loaded into
       ``PATTERN_DATA``
   * - 2 latency buffer
     - row read
     - the 16 words of a row that is not stale
   * - 3 row ring
     - row read for a window
     - the 16 words of the row. A row shared by two windows is read, and counted, once for each.
   * - 4 descriptors
     - descriptor read
     - both halves of both copies. An uncorrectable event is counted when any half of either copy fails,
       even when the other copy decodes and the fragment has no descriptor-error flag.
   * - 5 spy
     - word read
     - each word read after the capture is done
   * - 6 coordinate tables
     - scrubber read
     - the entry that the scrubber reads. Trigger-path reads and read-backs through ``COORD_DATA`` are not
       included.
   * - 7 output FIFOs
     - cycle
     - the words accepted at either port in the cycle. The framing field has its own pair of events (see
       `Output sharing`_).

A word of the event buffer ring with a double error is sent as an errored stub word. Header 1 and header
2 are sent before the rows are read, so they describe the rows as written and do not show the change.
Trailer 0 then has the ring-error flag set. The limit counts the words present in the crossing words as
sent, and the truncated flag in trailer 0 is set when words were dropped, even if the stub count in header
2 does not exceed the limit.

Coordinate tables
~~~~~~~~~~~~~~~~~

The coordinate table of link ``n`` is one single-port 256 x 32 macro, memory 6. Entry ``e`` is word
``e`` of the macro and holds the code word of its angle: bits 11:0 are the angle, bits 17:12 the six
check bits of the Hsiao code above, and bits 31:18 are written 0 and ignored on read. The tables are not
cleared by any reset.

Every table is read for the trigger path at the row edge, the edge that ends the cycle after the first
cycle of each crossing (see `Coordinate conversion`_). The only other edge at which a table can be
accessed is the free edge, which ends the first cycle of the crossing. A stretched crossing also has one
free edge, because its middle cycle ends with the row edge and no table is accessed at the end of its
third cycle. One table access is made at a free edge, the first of the following that has work:

1. a slow-control read or write (see `Coordinate access`_),
2. a pending write-back of the scrubber,
3. a scrubber read.

The scrubber reads the tables of the links whose ``COORD_ENABLE`` bit is set in the crossing of the free
edge, one entry at a time. It keeps a position, table ``t`` and entry ``e``, and reads the first position
in the order ``(t, e)``, ``(t + 1, e)`` to ``(15, e)``, then ``(0, e + 1)`` and so on, whose table is
enabled, with entry 255 followed by entry 0. The position then moves to the one after the entry read.
So entry ``e`` of every enabled table is read in ascending table order before entry ``e + 1`` of any.
With no bit of ``COORD_ENABLE`` set the scrubber reads nothing. A core reset sets the position to table
0 and entry 0, so the first entry read after it is entry 0 of the lowest enabled table. Every free edge
that makes no slow-control access or write-back makes a scrubber read while a bit of ``COORD_ENABLE``
is set. With ``k`` tables enabled and ``COORD_ENABLE`` unchanged, every entry of an enabled table is
therefore read by the scrubber at least once in every ``256 * k`` crossings, plus one crossing for each
slow-control access and each write-back made in between.

.. list-table:: Scrubber outcome
   :header-rows: 1

   * - Entry read
     - Count
     - Write-back
   * - clean
     - none
     - none
   * - single error
     - monitor event 34
     - the code word as read, with the located bit inverted
   * - double error
     - monitor event 35. Its table and entry are latched in ``COORD_STATUS`` when bit 31 is clear.
     - the code word of the reserved angle 0xFFF

An entry read at the free edge of crossing ``c`` is checked in the cycle after that edge. The monitor
event of an error is signalled in the second cycle after that edge, and an uncorrectable entry is latched
in ``COORD_STATUS`` at the end of that cycle. The write-back is made at the free edge of ``c + 1``, or at
the first later free edge not taken by slow control. The scrubber reads nothing while a write-back is pending, so at most one is pending. A
slow-control write of the same entry made before the write-back cancels it. A write-back is made even
when the enable bit of its table was cleared after the read.

The write-back of a single error is never encoded afresh, so an upset of the code word that the
scrubber holds leaves an entry that decodes with a single or double error, never a valid code word with
a wrong angle. The reserved angle that replaces a double error is what the trigger path gave for that
entry already, so its slots do not change. The entry is counted once, and software finds it in
``COORD_STATUS`` and loads it again.

Triplicated state
~~~~~~~~~~~~~~~~~

All state machines and all control state are triplicated with majority voters: FSM states, RAM and FIFO
pointers, credits and run entries, the crossing phase, the crossing and event counters, the restart
counts of the timing unit and the builder, the aligner's
delays, delay selects, arrivals, reference and row discontinuity flag, the playback row stage of the
pattern injector, every configuration register, the register file's staging and command
pulses, the address and pending accesses of the pattern and coordinate access ports, the position, state
and pending write-back (valid, kind, table and entry) of the coordinate scrubber, the access handshake of
the coordinate tables, the coordinate enable taken with the row, ``COORD_STATUS``, the I2C target, the
alarm register, the framing bits (crossing word, last word) of the ring words on their way to the
builder, the last flag and return kind of the words in the builder's output stage, and in the output
share its FIFO pointers, prefetch valids, the fragment in progress and its
output, the output chosen last, the words, credits, run entries and fragments held by each output and the
pending flushes.
The voted value is written back into all three copies every cycle, so an upset copy is corrected at the
next edge and the vote never shows it.

Each unit, and each link receiver, takes the crossing strobe from a triplicated copy of its own, loaded
from the flywheel's next state, and forms phase from it and the flywheel's stretch signal. Both match the
flywheel in every cycle.

Each unit reports a voter mismatch to the monitor in the cycle of the mismatch, or one cycle later from
the aligner, the trigger matcher, the event buffer and the slow control. A receive-side voter reports
through its link's event synchronizer, a few core cycles later. The SEU counter counts the core
cycles that carry a report, so an upset of one copy, or of two copies of one register in one cycle, counts
exactly once. Upsets in several units in one cycle count once for each different reporting delay among
them.

An upset of two copies of one register in one cycle wins the vote, and the upset value is then written
back into the third copy. The register holds that value exactly as if its logic had written it at that
edge, and nothing but the one SEU count reveals it. The outcome depends on the state.

.. list-table:: Upset of two copies of one register
   :header-rows: 1

   * - State
     - Outcome
     - Restored by
   * - configuration register
     - as a write of the upset value, seen by the units from the next cycle instead of at a crossing
       boundary. An active shadow value acts as an applied shadow change, so a new offset or orbit marks
       a discontinuity and a new orbit starts a realign-all.
     - a write, a core reset. An active shadow value needs the write and the apply of a Resync.
   * - register-file staging and command pulses
     - one register write lost, added or changed, or one command bit acting once
     - nothing needed
   * - I2C target and line filters
     - the transfer in progress is corrupted (wrong register, data or acknowledge), and SDA can stay
       pulled low until the master clocks SCL
     - the next START, or SCL pulses
   * - crossing phase
     - crossings lengthened or shortened by a cycle, or, from the acquisition state, none until the next
       strobe, whose byte is ignored. A phase left off the strobe is corrected by a re-phase, with its
       FIFO restarts and realign-all.
     - automatic
   * - per-unit copy of the crossing strobe
     - that unit alone sees a wrong crossing strobe and phase for one cycle, so its state can take one
       step too many or too few, with the outcome given here for that state. In the coordinate tables a
       wrong phase in the third cycle of a stretched crossing adds a free edge. An access made at it
       can give one slot of the frame of that crossing's row a wrong angle, and a scrubber read made at
       it can move the next visit of an entry one crossing past the bound.
     - as for that state, or a core reset where that state does not correct itself
   * - fast-command decoder (the byte sampled with the strobe and the decoded command)
     - the command of the crossing in progress can be lost or read as another command, so one accept,
       one crossing-counter or event-counter reset, or one Resync can be lost or added. Later crossings
       decode normally, and every accept decoded yields exactly one fragment, in order.
     - nothing needed
   * - fast-command shadow apply state (a Resync waiting for a quiet crossing, an apply held over a
       stretched crossing)
     - the staged shadow values applied once without a Resync, as an added Resync, or one apply lost
     - a Resync
   * - crossing counter, event counter
     - the counter goes on from the upset value. The first fragment after an event counter change has
       the event-mismatch flag.
     - a crossing-counter reset, an event-counter reset or Resync
   * - receiver, FIFO and link read state
     - a restart of that link: errored words, out of sync, readmission by the normal search
     - automatic
   * - aligner state of one link
     - that link only: errored words, out of sync, then readmitted or reported out of range
     - automatic, a Resync or realign-all
   * - aligner sequencer, counters and reference
     - every link can go out of sync and be readmitted with delays formed from the upset reference. The
       links stay aligned to one another, and the trigger latency of all of them moves by the same
       number of crossings.
     - the next realign-all
   * - pattern playback
     - playback starts, stops or jumps to another address
     - the next command
   * - PRBS checker lock state
     - the checker of that link locks or unlocks once, with its lock-loss or errored-pair count off by
       one
     - automatic, the checker relocks on the next PRBS words
   * - spy capture and read state
     - one capture started, stopped or read at another address, or one ``SPY_DATA`` read wrong
     - the next arm or spy address write
   * - coordinate scrubber position, state and pending write-back
     - entries read out of order or skipped for one pass, one table error counted wrongly, or one
       write-back lost or made into another entry, which then holds the angle of the entry read, or the
       reserved angle, as a valid code word
     - a write of that entry through ``COORD_DATA``
   * - coordinate access port and the access handshake of the tables
     - one access lost, repeated, made at another entry or made as a write, so an entry can hold the
       last angle written as a valid code word, or one read-back wrong. ``COORD_ADDR`` and its
       auto-increment bit can change.
     - a write of ``COORD_ADDR``, and of the entry wrongly written
   * - coordinate enable taken with the row
     - the slots of one link in one trigger frame converted or left raw against its enable bit, with stub
       bit 31 giving the format that each slot has
     - automatic at the next row
   * - ``COORD_STATUS``
     - an uncorrectable entry not reported, or a wrong table and entry reported. Monitor event 35 and
       alarm bit 2 are not affected.
     - a write-one-to-clear of bit 31, which does not bring back a lost report
   * - latency buffer pointers and row count
     - the reads of up to ``D`` crossings return rows of other crossings, or are marked stale or not
     - automatic after ``D`` crossings
   * - trigger matcher, event buffer and builder
     - fragments can be lost, duplicated, merged, cut short or wrongly flagged, credits can be lost, and
       the readout can stop (for example a builder sent into its body state with no window being read)
     - a core reset only
   * - output share pointers, counts and assignment state
     - words of one output lost or repeated, a fragment split between the outputs, credits or run
       entries held wrongly, so that an output takes no fragment or returns a credit twice
     - a flush of that output while it is disabled, or a core reset
   * - alarm register
     - an alarm bit set or cleared
     - a write-one-to-clear

A core reset restores every guarantee of this specification. Until then an upset of two copies of
readout control state leaves no guarantee of one fragment per accept, of accept order or of progress on
the output.

Unprotected state
~~~~~~~~~~~~~~~~~

Data pipeline registers, monitoring counters, synchronizers and the receiver FIFO, which has a parity bit
per entry, are not triplicated. One upset of this state changes at most what the table gives, and never
stops the block.

.. list-table:: Upset of one unprotected flop
   :header-rows: 1

   * - State
     - Worst outcome
   * - receiver input, pairing and read registers
     - one word of that link changed, errored or lost, or a restart of that link
   * - receiver FIFO entry
     - the word is delivered errored by the parity check. Two upsets in one entry change the word
       unflagged.
   * - FIFO pointer and flush handshake synchronizers
     - one word of that link changed, and a restart of that link
   * - receive-side event synchronizers and count bases
     - one link receiver counter changed by up to 8, a latched bit set, or one SEU count
   * - aligner input, held and output registers
     - one word of one link in one row
   * - span registers of the aligner during a realign-all
     - a wrong reference, as an upset of two copies of the reference
   * - aligner copies of the error thresholds, the alignment timeout and the last crossing of the
       active orbit, loaded again in every cycle
     - the out-of-sync checks of one crossing judged against a wrong value, so a link can be masked and
       then readmitted, or the wait of a realign-all ended by a timeout
   * - selector output
     - one trigger frame, or ``trig_strobe_o`` missing or added in one crossing
   * - code word held by the coordinate scrubber for a write-back
     - the entry written back with a single or double error, which a later scrubber read corrects, or
       counts and replaces with the reserved angle
   * - code word of a ``COORD_DATA`` write, held by the access port until the free edge that writes it
     - the entry written with a single error, as given in `Coordinate access`_
   * - uncorrectable event register of the coordinate scrubber
     - monitor event 35 and alarm bit 2 raised or missed once, and the last entry read latched in
       ``COORD_STATUS`` or not latched
   * - latency buffer, matcher, ring and builder data registers
     - one word, one header field or one flag of the fragments whose windows hold it. An upset of the CRC
       register gives a wrong CRC word.
   * - descriptor register of the trigger matcher, in the cycle before the queue is written
     - one descriptor. A window can read other rows or another number of rows, and a run can yield another
       number of lost-event fragments, up to 16,777,215.
   * - builder output stage data registers
     - one fragment word changed, which the CRC shows at the receiver
   * - output FIFO data and prefetch registers, port registers
     - one data word changed, which the CRC shows at the receiver. The framing field is coded, so one
       upset of it is corrected.
   * - counters of the output share
     - one fragment or dropped count changed by a bit flip
   * - register-file staging data, I2C shift and byte registers, pattern, coordinate and counter port
       data
     - one register write or read with a wrong value
   * - counters, latched bits, event pulse and ``irq_o`` registers
     - one counter changed by a bit flip, one latched bit, one event counted or missed, or ``irq_o`` for
       one cycle
   * - reset synchronizers
     - a reset of that domain for one cycle, with the outcome given in `Resets`_

Slow control
------------

I2C
~~~

The device address is ``{4'b0101, i2c_addr_i}``. The target supports standard, fast and fast-mode-plus
rates, filters spikes shorter than 50 ns, and stretches no clock. SCL and SDA each pass a two-flop
synchronizer and a filter that takes a new level after five equal samples. A bit is therefore taken at
the seventh core edge after the first core edge at which the SCL pin is seen high. It is sampled in the
cycle that this seventh edge ends, and the crossing and phase of that cycle (see `Clocks and crossings`_)
are those in which a write's last data bit is sampled (see `Configuration timing`_).

A write is ``S, device+W, register address, data bytes..., P``. Data bytes go least significant first.
The register is written when its fourth byte is received, and the address then moves to the next
register. A read is ``S, device+W, register address, Sr, device+R, data bytes..., P``. The 32-bit value
of a register is captured in the cycle in which the acknowledge bit before its first byte is sampled, so
the four bytes belong together. That bit is the acknowledge of the device address for the first register
of a read, and the master's acknowledge of the fourth byte of the register before for a later one. After
the fourth byte the address moves on. A register address that is not in the map is not acknowledged,
and a read of it is not started. A wrong device address is not acknowledged. A stop in the middle of a
register discards the bytes of that register already received. When auto-increment reaches an unmapped
address, written data bytes are not acknowledged and read bytes are 0xFF. ``COUNTER_SELECT`` values from
236 up read 0.
A write to a shadowed register in the cycle in which the shadow values are applied stays pending.
``irq_o`` follows ``ALARM`` one cycle later.

Registers
~~~~~~~~~

Registers are 32 bits wide. Unused bits read as 0. Writes to read-only registers are acknowledged and
ignored.

.. list-table::
   :header-rows: 1

   * - Address
     - Name
     - Access
     - Reset
     - Fields
   * - 0x00
     - ID
     - RO
     - 0x5E7C0100
     - chip identifier
   * - 0x01
     - COMMAND
     - WO
     - 0
     - 0 realign-all, 1 pattern start, 2 pattern stop, 3 clear all counters, 4 clear latched statuses,
       5 spy arm, 6 spy trigger, 7 flush output 0, 8 flush output 1; each bit acts once when written as 1
   * - 0x02
     - LINK_ENABLE
     - RW
     - 0xFFFF
     - 15:0 link enabled
   * - 0x03
     - PATTERN_ENABLE
     - RW
     - 0
     - 15:0 pattern replaces link n during playback
   * - 0x04
     - LATENCY_DEPTH
     - RW shadow
     - 128
     - 9:0 depth D, values below 8 act as 8
   * - 0x05
     - WINDOW_SIZE
     - RW shadow
     - 3
     - 3:0 N, 0 acts as 1 and values above 8 as 8
   * - 0x06
     - ORBIT_LENGTH
     - RW shadow
     - 3564
     - 11:0 crossings per orbit, values below 128 act as 128
   * - 0x07
     - GLOBAL_OFFSET
     - RW shadow
     - 0
     - 4:0 crossings added to every link's delay
   * - 0x08
     - SYNC_CONTROL
     - RW
     - 0x0000_1008
     - 7:0 ``err_consecutive`` (0 acts as 1), 15:8 ``err_in_span`` (0 acts as 1)
   * - 0x09
     - RX_CONTROL
     - RW
     - 4
     - 3:0 ``order_slip`` (0 acts as 1)
   * - 0x0A
     - TRUNC_LIMIT
     - RW
     - 128
     - 7:0 stub words per fragment, 0 acts as 1 and values above 128 as 128
   * - 0x0B
     - THROTTLE
     - RW
     - 0x0000_2030
     - 6:0 ``throttle_high``, 14:8 ``throttle_low``
   * - 0x0C
     - PATTERN_CONTROL
     - RW
     - 0
     - 7:0 last playback address, 8 loop, 9 start on test pulse
   * - 0x0D
     - ALIGN_TIMEOUT
     - RW
     - 0x4000
     - 15:0 crossings to wait for lock
   * - 0x0E
     - ALIGN_CONTROL
     - RW
     - 0
     - 1:0 guard in crossings, used by the next realign-all
   * - 0x10
     - SHADOW_STATUS
     - RO
     - 0
     - 0 applied since the last shadow write, 1 pending
   * - 0x11
     - ALIGN_STATUS
     - RO
     - 0
     - 1:0 state (0 waiting for lock, 1 measuring, 2 aligned), 2 timeout, 3 done
   * - 0x12
     - ALIGN_REFERENCE
     - RO
     - 0
     - 11:0 reference ``R`` in the arrival counter, 27:16 crossing counter ``bx`` of the core crossing
       whose row holds aligned crossing 0, valid while ``ALIGN_STATUS`` shows done, following a
       crossing-counter reset or offset change from the next row and held during a realign-all
   * - 0x13
     - LINK_MASKED
     - RO
     - 0xFFFF
     - 15:0 link masked now
   * - 0x14
     - LINK_OUT_OF_RANGE
     - RO
     - 0
     - 15:0 link out of range
   * - 0x15
     - CROSSING
     - RO
     - 0
     - 11:0 crossing counter
   * - 0x16
     - EVENT_COUNTER
     - RO
     - 0
     - 23:0 event counter
   * - 0x17
     - READOUT_STATUS
     - RO
     - 0
     - 6:0 descriptor entries in use, 8 throttle, 9 quiet, 10 pattern playing
   * - 0x18
     - ALARM
     - RW1C
     - 0
     - 17:0 sticky alarm bits, written ones clear them
   * - 0x19
     - IRQ_MASK
     - RW
     - 0x3FFFF
     - 17:0 set bits keep their alarm from ``irq_o``
   * - 0x1A
     - SEU_COUNT
     - RO
     - 0
     - 15:0 voter mismatches
   * - 0x20
     - PATTERN_ADDR
     - RW
     - 0
     - 7:0 word address, 11:8 link, 30 (read only) the last word read back had a double error, 31
       auto-increment after each data access, carrying from word 255 into the next link
   * - 0x21
     - PATTERN_DATA
     - RW
     - 0
     - 31:0 pattern word (see `Pattern access`_)
   * - 0x22
     - COUNTER_SELECT
     - RW
     - 0
     - 7:0 counter index
   * - 0x23
     - COUNTER_DATA
     - RO
     - 0
     - 15:0 selected counter
   * - 0x24
     - COUNTER_CLEAR
     - WO
     - 0
     - 7:0 index of one counter to clear
   * - 0x28
     - PRBS_ENABLE
     - RW
     - 0
     - 15:0 link n in PRBS mode
   * - 0x29
     - PRBS_STATUS
     - RO
     - 0
     - 15:0 PRBS checker of link n locked
   * - 0x2C
     - SPY_CONTROL
     - RW
     - 0
     - 3:0 link, 6:4 trigger source, 13:8 pre-trigger depth ``P``; taken at the arm command
   * - 0x2D
     - SPY_STATUS
     - RO
     - 0
     - 0 armed, 1 triggered, 2 done, 27:16 crossing counter ``bx`` of the trigger row
   * - 0x2E
     - SPY_ADDR
     - RW
     - 0
     - 5:0 word address, 17:16 (read only) status of the word read, 29 (read only) not ready, 30 (read
       only) the word read had a double error, 31 auto-increment after each read of ``SPY_DATA``
   * - 0x2F
     - SPY_DATA
     - RO
     - 0
     - 31:0 stub of the word read
   * - 0x30
     - COORD_ENABLE
     - RW
     - 0
     - 15:0 slot of link n converted
   * - 0x31
     - COORD_ADDR
     - RW
     - 0
     - 7:0 entry, 11:8 table (link), 30 (read only) the last entry read back had a double error, 31
       auto-increment after each data access, carrying from entry 255 into the next table
   * - 0x32
     - COORD_DATA
     - RW
     - 0
     - 11:0 angle (see `Coordinate access`_)
   * - 0x33
     - COORD_STATUS
     - RO, bit 31 RW1C
     - 0
     - 7:0 entry, 11:8 table of the first uncorrectable entry found by the scrubber, 31 latched, written
       1 clears it
   * - 0x34
     - OUTPUT_ENABLE
     - RW
     - 1
     - 1:0 output n takes new fragments
   * - 0x36 + n
     - OUTPUT_STATUS n
     - RO
     - 0x01000000 (n = 0), 0 (n = 1)
     - 9:0 words held, 20:16 window credits held, 21 a run entry held, 22 a fragment is being written to
       the output, 23 flush pending, 24 ``OUTPUT_ENABLE`` bit n
   * - 0x40 + n
     - LINK_STATUS n
     - RO
     - 0
     - 6:0 total delay, 9:8 state (0 masked, 1 aligned, 2 out of range, 3 disabled), 23:12 arrival
       ``p(n)``
   * - 0x50 + n
     - LINK_LATCHED n
     - RW1C
     - 0
     - 5:0 latched loss of signal, idle, carrier extend, error propagation, order error, FIFO slip

The register header ``sw/sey_roc_regs.h`` gives the same map to software.

Configuration timing
~~~~~~~~~~~~~~~~~~~~

A register write is committed at the end of the last cycle of the crossing ``X`` in which its last data
bit is sampled, whatever the phase of the sampling cycle. A write sampled in a phase-0 cycle, or in the
middle cycle of a stretched crossing, waits in a staging register for that last cycle. The units see the
new value from the first cycle of crossing ``S = X + 1``, and a ``COMMAND`` bit or a write-one-to-clear
acts from that first cycle. The shadowed registers follow their own rule, given after the table.

The table gives, for a write taking effect in crossing ``S``, the first row, crossing or accept that shows
it. The word or pair of a link delivered in crossing ``w`` is the one that enters its delay line in ``w``,
whichever cycle its FIFO read falls in. The row of crossing ``w`` is the aligned row of core crossing ``w`` as the selector and the latency
buffer receive it, after pattern injection (see `Trigger path`_). Every entry holds at either phase of the
sampling cycle and in a stretched crossing. A status that is said to change in a crossing can be read
with its new value from the second cycle of that crossing, except the statuses kept by the aligner
(``LINK_STATUS``, ``LINK_MASKED``, ``LINK_OUT_OF_RANGE``, ``ALIGN_STATUS`` and ``ALIGN_REFERENCE``),
which change at the end of the cycle after the first one, and the aligner counters, which change one
cycle later. The statuses read the new value from the first cycle of the next crossing, or from the third
cycle of a stretched crossing, and the aligner counters from the second cycle of the next crossing, or
from the first cycle of the next crossing after a stretched one.

.. list-table:: First effect of a write taking effect in crossing S
   :header-rows: 1
   :widths: 18 18 64

   * - Register
     - Field
     - First effect
   * - ``LINK_ENABLE``
     - bit ``n`` cleared
     - Row of ``S + 1``: link ``n`` is masked. ``LINK_STATUS`` shows it disabled from crossing ``S``. The
       row of ``S`` is delivered as before. From crossing ``S`` on the link takes no part in the lock test, the
       arrivals of a realign-all or monitor event 30.
   * - ``LINK_ENABLE``
     - bit ``n`` set
     - Row of ``S + 1``: link ``n`` is masked and searching, and ``LINK_STATUS`` shows it masked from
       crossing ``S``. Its new run at the delay-line input starts
       with the word that enters in crossing ``S``, and only a marker entering in ``S`` or later gives
       its arrival. It is readmitted by the rules of `Alignment`_. With a clean input from crossing ``S``
       on and no realign-all running, the first row with the link is the row of ``b + orbit + 2``, ``b``
       being the crossing in which its first marker from ``S`` on enters the delay line.
   * - ``PRBS_ENABLE``
     - bit ``n`` set
     - As a ``LINK_ENABLE`` clear in ``S``. The checker takes the pair delivered in crossing ``S`` as its
       first, unlocked. The receiver keeps its word phase for every word judged with the new
       value, with the same bound as ``RX_CONTROL``.
   * - ``PRBS_ENABLE``
     - bit ``n`` cleared
     - As a ``LINK_ENABLE`` set in ``S``. The checker checks no pair delivered in crossing ``S`` or later
       and is unlocked from crossing ``S``, without counting a lock loss.
   * - ``PATTERN_ENABLE``
     - bit ``n``
     - Row of ``S``: from that row on, link ``n`` is replaced, or no longer replaced, in every row that
       playback injects.
   * - ``COORD_ENABLE``
     - bit ``n``
     - Row of ``S``: from that row on, a slot of link ``n`` is converted, or raw again. The scrubber reads
       table ``n``, or leaves it out, from the free edge of crossing ``S`` on.
   * - ``SYNC_CONTROL``
     - ``err_consecutive``, ``err_in_span``
     - Row of ``S``: its out-of-sync test uses the new value, and the search uses it for the word that
       enters the delay line in ``S``. The counts of errored crossings and words gathered before ``S``
       are kept.
   * - ``RX_CONTROL``
     - ``order_slip``
     - Receive side. A word sampled at the pins more than four core cycles after crossing ``S`` starts
       is judged with the new value, a word sampled at most three cycles after it with the old value,
       and a word in between with either. The count of crossings with both markers wrong is kept, so a
       lower value completes a slip at the next such crossing when the count already reaches it.
   * - ``TRUNC_LIMIT``
     -
     - Accept of crossing ``S`` on. A fragment of an earlier accept keeps the limit of its accept.
   * - ``THROTTLE``
     - ``throttle_high``, ``throttle_low``
     - Compared with the entries in use from the first cycle of ``S``, so ``throttle_o`` can change from
       the second cycle of ``S``. Monitor event 18 and ``READOUT_STATUS`` bit 8 follow ``throttle_o``.
   * - ``PATTERN_CONTROL``
     - 7:0 last address, 8 loop
     - The step made after the row of ``S + 1``. If the address played in the row of ``S + 1`` is at or
       above the new last address, the row of ``S + 2`` gets address 0 when the new bit 8 is set and
       passes unchanged otherwise.
   * - ``PATTERN_CONTROL``
     - 9 start on test pulse
     - Test pulse of crossing ``S`` on.
   * - ``ALIGN_TIMEOUT``
     -
     - Compared with the wait count in crossing ``S`` on (see `Realign-all timing`_).
   * - ``ALIGN_CONTROL``
     - guard
     - Realign-all that starts in crossing ``S`` or later. A realign-all takes the guard in the crossing
       in which it starts, and the readmission bound ``63 + g`` uses the guard of the last realign-all.
   * - ``SPY_CONTROL``
     -
     - Arm command that takes effect in crossing ``S`` or later.
   * - ``IRQ_MASK``
     -
     - ``irq_o`` from the second cycle of ``S``.
   * - ``ALARM``
     - bits written 1
     - Cleared at the end of the first cycle of ``S``. A bit whose source is signalled in crossing ``S``
       or later stays set. ``ALARM`` shows the clear from the second cycle of ``S`` and ``irq_o`` one
       cycle later.
   * - ``LINK_LATCHED n``
     - bits written 1
     - Cleared at the end of the first cycle of ``S``. A bit stays set when its event reaches the core
       in crossing ``S`` or later, which is the case for a word sampled at the pins at most three core
       cycles before crossing ``S`` starts, or later. An event of a word sampled five or more cycles
       before it does not keep the bit set.
   * - ``COORD_STATUS``
     - bit 31 written 1
     - Cleared with bits 11:0 at the end of the first cycle of ``S``. ``COORD_STATUS`` reads 0 from the
       second cycle of ``S`` until an entry latches. The clear wins over an uncorrectable event signalled
       in the first cycle of ``S``, which comes from a scrubber read before ``S``, so no entry read before
       ``S`` is latched after the clear. The first uncorrectable entry read at the free edge of ``S`` or
       later latches.
   * - ``COMMAND``
     - 0 realign-all
     - Row of ``S + 1``: every enabled link is masked. The row of ``S`` is delivered through the old
       delays and declares no link out of sync. The wait starts in crossing ``S + 1``.
   * - ``COMMAND``
     - 1 pattern start
     - Row of ``S + 2`` gets address 0. ``READOUT_STATUS`` bit 10 is set from crossing ``S``.
   * - ``COMMAND``
     - 2 pattern stop
     - Row of ``S + 2`` passes unchanged. The row of ``S + 1`` is the last one injected.
   * - ``COMMAND``
     - 3 clear all counters
     - Every counter reads 0 through crossing ``S`` and counts the events signalled in crossing
       ``S + 1`` and later (see `Counters`_).
   * - ``COMMAND``
     - 4 clear latched statuses
     - As a write of all ones to every ``LINK_LATCHED`` register.
   * - ``COMMAND``
     - 5 spy arm
     - ``SPY_CONTROL`` in force in crossing ``S`` is taken. ``SPY_STATUS`` shows armed from crossing
       ``S + 1``, and the row of ``S + 2`` is the first row written.
   * - ``COMMAND``
     - 6 spy trigger
     - Row of ``S + 2`` is the trigger row of source 0.
   * - ``COMMAND``
     - 7, 8 flush output 0, 1
     - Taken or ignored in the first cycle of ``S`` (see `Output sharing`_). ``OUTPUT_STATUS`` shows it
       pending from the second cycle of ``S`` until the cycle after it acts.
   * - ``OUTPUT_ENABLE``
     -
     - A fragment whose first word is offered in the first cycle of ``S`` or later is assigned with the
       new bits. ``OUTPUT_STATUS`` bit 24 shows them from the first cycle of ``S``.
   * - ``SPY_ADDR``
     - write
     - The word is read in the second cycle of ``S``, or bit 29 is set when the spy is not done in that
       cycle. The answer is in ``SPY_DATA`` and ``SPY_ADDR`` from the fifth core cycle counted from the
       first cycle of ``S``.
   * - ``COUNTER_CLEAR``
     - index
     - As ``COMMAND`` bit 3, for the one counter.
   * - ``PATTERN_ADDR``
     -
     - The word is read from the memory in the second cycle of ``S`` and is in ``PATTERN_DATA`` from the
       fifth core cycle counted from the first cycle of ``S`` (the first cycle of ``S + 2`` when no
       crossing is stretched).
   * - ``PATTERN_DATA``
     - write
     - The memory is written in crossing ``S``, after the playback read of that crossing. The word is
       played from the row of ``S + 2`` on.
   * - ``COORD_ADDR``
     -
     - The entry is read at the end of the first cycle of ``S`` and is in ``COORD_DATA``, with bit 30 of
       ``COORD_ADDR``, from the fourth core cycle counted from the first cycle of ``S``.
   * - ``COORD_DATA``
     - write
     - The entry at ``COORD_ADDR`` is written at the end of the first cycle of ``S`` and is used from the
       row of ``S`` on. ``COORD_DATA`` shows the written value from the first cycle of ``S``. With
       ``COORD_ADDR`` bit 31 set, ``COORD_ADDR`` shows the next entry from the first cycle of ``S``, and
       that entry is read at the end of the first cycle of ``S + 1`` and is in ``COORD_DATA`` from the
       fourth core cycle counted from the first cycle of ``S + 1``.
   * - ``LATENCY_DEPTH``, ``WINDOW_SIZE``
     - shadowed
     - Accept of crossing ``A`` on.
   * - ``ORBIT_LENGTH``
     - shadowed
     - Crossing counter of crossing ``A + 1`` on. Every enabled link is masked from the row of
       ``A + 1``, and the row of ``A + 2`` is the first counted after the discontinuity. The row of
       ``A`` counts in the old orbit (see `Alignment`_).
   * - ``GLOBAL_OFFSET``
     - shadowed
     - Row of ``A + 2``, the first row through the new delays and the first counted after the
       discontinuity.

``LATENCY_DEPTH``, ``WINDOW_SIZE``, ``ORBIT_LENGTH`` and ``GLOBAL_OFFSET`` are written into shadow
copies. A Resync arms them. They take effect in the crossing ``A`` after the first crossing, from the
Resync's crossing on, in which no window or run is open or pending (see `Credits and runs`_), counting a
window opened by an accept in that crossing. ``SHADOW_STATUS`` bit 0 is then set. The values applied are
those of the writes that take effect in crossing ``A - 1`` or earlier. A shadow write that would take
effect in crossing ``A`` itself stays pending until the next Resync. Depth and window size apply to the
accepts of crossing ``A`` on, so no window ever straddles a change of either.

A new global offset or orbit length reaches the aligned stream two crossings later. The rows of ``A`` and
``A + 1`` still come through the old delays, and the row of ``A + 2`` is the first row through the new
delays and the first row counted after the discontinuity (see `Stale rows`_). The delay was chosen
because the aligner reads a row's word from its delay line in the crossing before that row, when the
quiet test of the crossing before ``A`` is not yet decided. The aligned stream has a discontinuity only
when the applied global offset or orbit length differs from the value before, so a Resync with no new
shadow values marks no row stale.

Pattern access
~~~~~~~~~~~~~~

Writing ``PATTERN_DATA`` writes the word at ``PATTERN_ADDR``. Writing ``PATTERN_ADDR`` reads that word
into ``PATTERN_DATA``, where it is ready before any I2C master can read it. With ``PATTERN_ADDR`` bit 31
set, every read or write of ``PATTERN_DATA`` moves the address to the next word and reads that word into
``PATTERN_DATA``. A pattern word written by a write that takes effect in crossing ``S`` is played from the
row of crossing ``S + 2`` on. An access is served in the
phase in which playback does not read, so an access to the word that playback reads in the same crossing
does not disturb it: playback gets the old word and the write lands after it. A word read back with a
double error is returned as stored and counted as uncorrectable. The ECC event of a word read back
reaches the pattern counters and the alarm register one or two core cycles after the word is loaded into
``PATTERN_DATA``.

Coordinate access
~~~~~~~~~~~~~~~~~

Writing ``COORD_DATA`` writes its bits 11:0, with their check bits, into the entry at ``COORD_ADDR``.
Writing ``COORD_ADDR`` reads that entry into ``COORD_DATA``, where it is ready before any I2C master can
read it. With ``COORD_ADDR`` bit 31 set, every read or write of ``COORD_DATA`` moves the address to the
next entry and reads that entry into ``COORD_DATA``. The address carries from entry 255 into entry 0 of
the next table, and from table 15 into table 0. A write leaves the written value in ``COORD_DATA`` until
an entry is read into it, and clears ``COORD_ADDR`` bit 30.

An entry read back with a single error is returned corrected. An entry with a double error is returned
as stored, with ``COORD_ADDR`` bit 30 set. Neither is counted, and the entry is left as it is, because the
scrubber alone counts and repairs table errors. Any table can be accessed, whether its link is enabled
or not.

Slow control and the scrubber use the free edges, and the trigger path reads at the row edge (see
`Coordinate tables`_). At a free edge a slow-control access goes first, then a pending write-back of the
scrubber, then a scrubber read. An access in crossing ``S`` comes before the trigger-path read of ``S``,
so an access to the entry that the path reads in the same crossing never disturbs the path. After a write
in ``S`` the row of ``S`` gets the new angle, and the row of ``S - 1`` got the old one. A slow-control
write of an entry whose write-back is pending cancels the write-back, so the written angle stays. A read
of such an entry returns it corrected, or as stored with bit 30 set, and leaves the write-back pending.

A write takes only its own free edge, so the read of the next entry that follows it with bit 31 set is
made at the free edge of the next crossing (see `Configuration timing`_). An entry read at a free edge is
in ``COORD_DATA``, with ``COORD_ADDR`` bit 30, from the third core cycle after that edge. A read of
``COORD_DATA`` moves the address at the end of the cycle in which its value is captured for the first
byte (see `I2C`_). With bit 31 set, the next entry is then read at the first free edge after that edge.

The access port encodes a ``COORD_DATA`` write as the register write commits, and holds the code word
until the free edge that writes it into the table. An upset of one held bit in that time leaves the
entry with a single error, which the trigger path and a read-back correct. An upset of two held bits
leaves a double error, which the trigger path gives as the reserved angle and a read-back returns with
bit 30 set. The scrubber then handles the entry as any other with that error
(see `Coordinate tables`_), so no upset of the held word leaves a valid wrong angle. The written value
shown in ``COORD_DATA`` is held apart from the code word.

Triplicated registers
~~~~~~~~~~~~~~~~~~~~~

A register write in the cycle in which a voter corrects an upset copy loads the written value into all
three copies, so the write wins.

Counters
~~~~~~~~

All counters are 16 bits and saturate. A counter read while it increments returns either value, and a
clear in the same cycle as an increment wins. ``COMMAND`` bit 3 clears every counter and
``COUNTER_CLEAR`` clears one.

.. list-table::
   :header-rows: 1

   * - Index
     - Counter
   * - 6n + k
     - link receiver n, k: 0 loss of signal, 1 idle, 2 carrier extend, 3 error words, 4 stubs with an
       order error, 5 FIFO slips
   * - 96 + 4n + k
     - aligner link n, k: 0 errored words, 1 out of sync, 2 readmissions, 3 misplaced BC0
   * - 160 + e
     - monitor event e (below)
   * - 200 + n
     - PRBS checker of link n, errored pairs while locked
   * - 216 + n
     - PRBS checker of link n, lock losses
   * - 232 + n
     - output n, fragments whose last word was accepted at its port
   * - 234 + n
     - output n, fragments dropped by flushes

.. list-table:: Monitor events
   :header-rows: 1

   * - e
     - Event
   * - 0
     - SEU (a core cycle with any voter mismatch)
   * - 1 + 2m, 2 + 2m
     - memory m corrected, uncorrectable: m = 0 delay lines, 1 pattern, 2 latency buffer, 3 row ring,
       4 descriptors, 5 spy
   * - 13
     - accepts
   * - 14
     - lost events
   * - 15
     - truncated fragments
   * - 16
     - descriptor errors
   * - 17
     - event mismatches
   * - 18
     - crossings with throttle set
   * - 19
     - core cycles in which the last word of a fragment is accepted at either port
   * - 20
     - crossings with any link errored
   * - 21
     - out-of-sync declarations
   * - 22, 23, 24
     - fast command single errors, double errors, unused codes
   * - 25, 26, 27
     - missing strobes, misplaced strobes, re-phases
   * - 28
     - BC0 mismatches
   * - 29
     - alignment timeouts
   * - 30
     - crossings with any link receiver word not clean, counting only the links whose ``LINK_ENABLE``
       bit is set in that crossing
   * - 31
     - crossings in which a masked link is found out of range
   * - 32
     - crossings with an errored pair on any locked PRBS checker
   * - 33
     - crossings with a lock loss on any PRBS checker
   * - 34, 35
     - memory 6 (coordinate tables) corrected, uncorrectable, counted by the scrubber
   * - 36, 37
     - memory 7 (output FIFOs) data word corrected, uncorrectable
   * - 38, 39
     - output FIFO framing field corrected, uncorrectable

A clear by ``COMMAND`` bit 3 or ``COUNTER_CLEAR`` that takes effect in crossing ``S`` holds the counter
at 0 in every cycle of ``S``, so it counts exactly the events signalled in crossing ``S + 1`` and later.
An alarm bit cleared in ``S`` stays set for a source signalled in ``S`` or later (see `Alarms`_). The
crossing in which an event is signalled is given below.

.. list-table:: Crossing in which an event is signalled
   :header-rows: 1

   * - Counters
     - Crossing
   * - link receiver ``k`` = 0 to 4
     - Receive side. After a clear taking effect in ``S``, the event of a word sampled at the pins at
       most three core cycles before crossing ``S + 1`` starts, or later, is counted, and that of a word
       sampled five or more cycles before it is not.
   * - link receiver ``k`` = 5, monitor event 30
     - the crossing in which the word is delivered
   * - aligner, monitor events 1, 2, 20, 21, 31
     - the crossing of the row
   * - monitor events 3, 4 during playback
     - the crossing after the row
   * - monitor events 5, 6
     - the crossing in which the row is read, ``w + D`` for the row of ``w``
   * - monitor events 13, 14
     - the crossing after the accept
   * - monitor event 18
     - a crossing whose first cycle has ``throttle_o`` set
   * - monitor events 22, 23, 24, 28
     - the crossing of the strobe that carries the byte
   * - monitor event 25
     - the crossing whose strobe is missing
   * - monitor event 26
     - the crossing of the cycle after the misplaced strobe
   * - monitor event 27
     - the stretched crossing
   * - monitor event 29
     - the crossing ``E`` in which the wait of a realign-all times out
   * - PRBS counters
     - the crossing in which the pair is delivered
   * - monitor events 32, 33
     - the crossing after the one in which the pair is delivered
   * - monitor events 0, 7 to 12, 15 to 17, 19, 34 to 39, and 3, 4 for a read-back, output counters
     - the cycle of the event, which depends on the output, the I2C accesses, the scrubber or the upset.
       A flush adds every dropped fragment in the cycle in which it acts.

Alarms
~~~~~~

.. list-table::
   :header-rows: 1

   * - Bit
     - Source
   * - 0
     - SEU
   * - 1
     - ECC corrected (any memory, monitor event 1, 3, 5, 7, 9, 11, 34, 36 or 38)
   * - 2
     - ECC uncorrectable (any memory, monitor event 2, 4, 6, 8, 10, 12, 35, 37 or 39)
   * - 3
     - link out of sync
   * - 4
     - link error word (monitor event 20 or 30)
   * - 5
     - fast command single error
   * - 6
     - fast command double error
   * - 7
     - fast command unused code
   * - 8
     - strobe missing or misplaced
   * - 9
     - BC0 mismatch
   * - 10
     - alignment timeout
   * - 11
     - event lost
   * - 12
     - fragment truncated
   * - 13
     - descriptor error
   * - 14
     - event mismatch
   * - 15
     - throttle set
   * - 16
     - PRBS error (monitor event 32 or 33)
   * - 17
     - link out of range (monitor event 31)

A source and a write-one-to-clear of the same bit in one cycle leave the bit set.
``irq_o = |(ALARM & ~IRQ_MASK)``.
