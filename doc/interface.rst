Pocosin-MBIST interface specification
=====================================

Pocosin-MBIST (top module ``pcs_mbist``) builds one histogram per channel and
slot from the photon timestamps of up to 16 TDC channels, streams every
finished histogram over AXI4-Stream, and tests, scrubs and repairs its
memories while they are in use. This document specifies what is seen at the
ports and registers. It is the reference for the testbench and the C model.
Internal structure is described in the architecture document.

Everything runs on one clock, ``clk_i``. A signal is said to be high "in cycle
t" when it is sampled high at the rising edge that ends cycle t.

Parameters
----------

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``NumChannels``
     - 16
     - TDC channels, 16 or 4 (layout size)
   * - ``NumSpares``
     - 2
     - spare banks
   * - ``NumWrappers``
     - 4
     - memory wrappers on the memory test bus, 0 to 8
   * - ``WrapWordsLog2``, ``WrapWidth``, ``WrapRowLog2``
     - four buffers
     - geometry of each wrapper, see Memory wrappers

Derived sizes:

.. list-table::
   :header-rows: 1

   * - name
     - value
     - at 16 channels
   * - banks
     - ``2 * NumChannels + NumSpares``
     - 34
   * - bank words
     - 1,024 words of 55 bits
     -
   * - reference words
     - ``1024 * NumChannels`` words of 55 bits
     - 16,384

Ports
-----

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - clock, 425 MHz
   * - ``rst_ni``
     - in
     - 1
     - synchronous reset, active low
   * - ``evt_valid_i``
     - in
     - ``NumChannels``
     - event valid, one bit per channel
   * - ``evt_bin_i``
     - in
     - ``NumChannels`` x 12
     - bin index of the event (time in units of 500 ps), packed, channel c
       in bits ``12c+11:12c``
   * - ``evt_fine_i``
     - in
     - ``NumChannels`` x 3
     - fine time of the event in units of 62.5 ps below ``evt_bin_i``,
       packed, channel c in bits ``3c+2:3c``; ignored with the bin map at
       its reset value
   * - ``slot_start_i``
     - in
     - ``NumChannels``
     - first cycle of a new slot, one bit per channel
   * - ``m_axis_tvalid``
     - out
     - 1
     - readout stream valid
   * - ``m_axis_tready``
     - in
     - 1
     - readout stream ready
   * - ``m_axis_tdata``
     - out
     - 128
     - readout beat
   * - ``m_axis_tlast``
     - out
     - 1
     - last beat of a packet
   * - ``m_axis_tid``
     - out
     - 4
     - channel of the packet
   * - ``m_axis_tuser``
     - out
     - 37
     - slot sequence, invalid-point flag and the slot's bin map
   * - ``psel_i``
     - in
     - 1
     - APB select
   * - ``penable_i``
     - in
     - 1
     - APB enable
   * - ``pwrite_i``
     - in
     - 1
     - APB write
   * - ``paddr_i``
     - in
     - 12
     - APB byte address, bits 1:0 ignored
   * - ``pwdata_i``
     - in
     - 32
     - APB write data
   * - ``pstrb_i``
     - in
     - 4
     - APB write strobes
   * - ``pprot_i``
     - in
     - 3
     - APB protection, ignored
   * - ``prdata_o``
     - out
     - 32
     - APB read data
   * - ``pready_o``
     - out
     - 1
     - APB ready
   * - ``pslverr_o``
     - out
     - 1
     - APB error
   * - ``fault_o``
     - out
     - 2
     - dual-rail fault output
   * - ``irq_o``
     - out
     - 1
     - interrupt, active high, level
   * - ``fuse_req_o``
     - out
     - 1
     - fuse read request
   * - ``fuse_addr_o``
     - out
     - 7
     - fuse word address
   * - ``fuse_ack_i``
     - in
     - 1
     - fuse read acknowledge, ``fuse_data_i`` valid
   * - ``fuse_data_i``
     - in
     - 16
     - fuse word
   * - ``boot_test_i``
     - in
     - 1
     - strap, run the boot test
   * - ``boot_done_o``
     - out
     - 1
     - boot finished, slot starts and events accepted
   * - ``bank_pwr_req_o``
     - out
     - banks
     - power request, bit b for bank b, high asks for the bank to be switched
       off or retained
   * - ``bank_pwr_ret_o``
     - out
     - banks
     - retention (high) or full power-off (low) for the request
   * - ``bank_pwr_ack_i``
     - in
     - banks
     - power acknowledge, asynchronous, high while the bank is off or
       retained

The memory test bus ports (``mtb_*``) are listed under Memory wrappers.
All outputs are driven from flops.

Reset and initialization
------------------------

A cycle with ``rst_ni`` low resets the whole block at the rising edge that
ends it. Reset must be held for at least two cycles. An APB transfer that
completes in that first cycle has no effect. From that first edge until reset
is released the block accepts no transfer:
``pready_o`` and ``m_axis_tvalid`` are low, events and slot starts are
ignored, ``fault_o`` shows the fault code and ``irq_o`` is low. Reset clears
all configuration to its reset values, every counter, the fail-address FIFO,
the alarm and interrupt bits, the retirement and repair state, and the bank
roles, which return to their initial assignment:

* channel ``c`` owns bank ``2c`` as accumulate bank and bank ``2c+1`` as
  readout bank;
* the last ``NumSpares`` banks are in testing.

After reset the block boots (see Row repair and boot). After the boot power
phase, in which every bank's power acknowledge must settle low (see Power
gating of idle spares), every bank is cleared at all of its 1,088 physical
words (1,088 cycles, all banks in parallel), the
fuse records are loaded, the boot test runs when ``boot_test_i`` is high, and
the bank roles are assigned. In parallel the reference store is cleared (one
word per cycle, ``1024 * NumChannels`` cycles). A cleared reference word is
the encoding of zero data at its own address, so it decodes clean.
``boot_done_o`` and ``STATUS.init_done`` rise together once the roles are
assigned and the reference store is cleared. Until then:

* slot starts are ignored and events are rejected with reason "no slot";
* APB register accesses work; ``REF_CMD`` ends with ``pslverr_o`` and has no
  effect until the reference clear has finished, and works normally after it;
* ``fault_o`` shows the fault code.

Without the boot test, ``boot_done_o`` rises at most 32 cycles after the
later of the end of the reference clear and the end of the fuse load. A slot
start within four cycles of the
cycle in which ``boot_done_o`` first rises may or may not be taken; the
testbench waits for ``boot_done_o`` before it drives the first slot start.

Ports accept transfers from the first cycle after reset is released. An APB
access, an event and ``m_axis_tready`` in that cycle are handled normally.

Events and slots
----------------

Each channel receives at most one event per cycle. There is no
backpressure. A channel's slot begins in a cycle with ``slot_start_i[c]``
high (a boundary). The event in that same cycle belongs to the new slot and
is judged with the new slot's configuration. Slot starts of one channel must
be at least 64 cycles apart. Channels start slots independently, and any set
of channels may start slots in the same cycle.

Each slot has its own configuration, which is the channel's configuration in
force at the slot's boundary: ``enable`` and histogram ``length`` (1,024,
2,048 or 4,096 bins, that is 256, 512 or 1,024 words). Every slot of a channel
also has a slot sequence number. The slot that begins at the channel's first
boundary after initialization has number 0, and each later boundary adds one
(modulo 65,536), also for slots that are disabled or dropped.

An event in cycle t on channel c is accepted when all of the following hold,
and is otherwise rejected and counted under the first reason that applies:

.. list-table::
   :header-rows: 1

   * - order
     - condition
     - reject reason (counter)
   * - 1
     - initialization has finished and the channel has had a boundary since
     - no slot (``CH_REJ_NOSLOT``)
   * - 2
     - the slot is enabled
     - disabled (``CH_REJ_DISABLED``)
   * - 3
     - the slot has an accumulate bank (it is not dropped)
     - no bank (``CH_REJ_NOBANK``)
   * - 4
     - the event's bin under the slot's bin map (``evt_bin_i[c]`` with the
       map at its reset value) is below the slot's length
     - range (``CH_REJ_RANGE``)

Every accepted event increments ``CH_ACCEPTED`` and is counted exactly once:
either in its bin (see Bin maps and zoom histograms) of its slot's histogram, which saturates at
4,095, or, when the word that holds the bin is uncorrectable or poisoned, in
``CH_POISON_HITS``.

Histogram words and word states
-------------------------------

A histogram word holds four 12-bit bins and seven check bits of the Hsiao
(55,48) code of the ECC document. Bin ``b`` is in word ``b / 4``, lane
``b mod 4``, and lane ``l`` occupies data bits ``12l+11:12l``. The cleared
word is all zero. Reference words use the same layout, with the word address
folded into the check bits.

Every decoded word has one of four states:

.. list-table::
   :header-rows: 1

   * - code
     - state
     - syndrome
   * - 0
     - clean
     - zero
   * - 1
     - corrected
     - equal to one column of the check matrix
   * - 2
     - uncorrectable
     - any other value except 7'h7f
   * - 3
     - poisoned
     - 7'h7f

A poisoned word is the encoding of its data with all seven check bits
inverted.

When an accepted event hits a word:

* clean: the bin is incremented and the word written back.
* corrected: the corrected word is incremented and written back clean. The
  error is logged once as class ``bank_ce``.
* uncorrectable: the word is written back as the poison encoding of its data
  bits as read, the bin is not incremented, the event is a poisoned hit and
  the error is logged once as class ``bank_ue``, which raises the alarm.
* poisoned: the word is written back as read, so it stays poisoned, the event
  is a poisoned hit and nothing is logged.

Events close together on one word are counted exactly as if each had been
applied in order. A bit flip that strikes a word while an event on it is in
flight, between the engine's read and its write, is overwritten by that write
and is not logged. The state of a word seen by an event is the state left by
the previous event on that word, so only the first event that meets a
corrupted word logs it.

Slot boundaries and banks
-------------------------

Each channel has an accumulate bank and a readout bank. At a boundary of
channel c, the ending slot is handled first:

* If the ending slot was enabled and had an accumulate bank A, A becomes a
  readout bank and a readout packet for that slot will be sent.
* Otherwise no packet is sent for the ending slot. If the channel had an
  accumulate bank (the slot was disabled), the channel keeps it.

Then, if the channel has no accumulate bank, it takes its oldest readout bank
R if R has been read out and cleared, and otherwise stays without one. A slot
that begins enabled without an accumulate bank is dropped. The
channel reports an overrun: ``CH_OVERRUNS`` increments, a report of class
``overrun`` is logged (memory = R, address = channel) and the overrun
interrupt is raised. Every event of a dropped slot is rejected with reason
"no bank". Two slots are never mixed in one bank. R counts as read out and
cleared from the later of the cycle in which the last beat of its packet is
taken and the cycle in which its last clearing write is visible. The decision
uses the state of R as it stood in the cycle before the boundary, so R
finishing in the boundary cycle itself still gives an overrun. With
``m_axis_tready`` held high and no wait for a reference read, the first
boundary that takes R is 1, 511 or 767 cycles after the last beat of a packet
of 4,096, 2,048 or 1,024 bins, and a boundary one cycle earlier is an
overrun.

Readout stream
--------------

Every slot that was enabled and had an accumulate bank produces exactly one
packet. Packets are sent in the order of the boundaries that ended their
slots, and for boundaries in the same cycle in increasing channel order. A
packet of a slot with length L has L/4 beats, one per word, in increasing word
order. The beat for word w of channel c carries histogram word w and
reference word ``1024c + w``:

.. list-table::
   :header-rows: 1

   * - field
     - bits
   * - histogram bins 0 to 3 of the word
     - 47:0
   * - reference bins 0 to 3
     - 95:48
   * - histogram word state
     - 97:96
   * - reference word state
     - 99:98
   * - word index w
     - 109:100
   * - zero
     - 127:110

The bins are the corrected data for clean and corrected words and the data
bits as read for uncorrectable and poisoned words. In the fine region of a
zoom histogram the reference bins and their state follow the rule of Bin maps
and zoom histograms. ``m_axis_tid`` is the channel and ``m_axis_tlast``
marks the last beat. ``m_axis_tuser`` carries:

.. list-table::
   :header-rows: 1

   * - field
     - bits
   * - slot sequence number, every beat
     - 15:0
   * - invalid-point flag, set on the last beat when any histogram word of
       the packet, or any reference word read for it, was uncorrectable or
       poisoned, zero on every other beat
     - 16
   * - coarse width k of the slot's bin map, every beat
     - 18:17
   * - zoom z, every beat
     - 19
   * - fine width f, every beat
     - 21:20
   * - window start W with its low f bits zero, every beat
     - 36:22

The stream follows AXI4-Stream: once ``m_axis_tvalid`` is high it stays high
and all other outputs stay stable until a cycle with ``m_axis_tready`` high.
With ``m_axis_tready`` held high the engine sends one beat per cycle, except
while it waits for a reference read (at most 64 cycles per read). Between two
packets the engine finishes clearing the previous bank, so the next packet
starts about ``1024 - L/4`` cycles after the last beat of a packet of L
bins. A correctable or uncorrectable histogram word seen by the readout is logged as
``bank_ce`` or ``bank_ue``, and a reference word as ``ref_ce`` or ``ref_ue``.
Poisoned histogram words are not logged again. The design never poisons a
reference word, so a reference word that decodes as poisoned is logged as
``ref_ue``.

A reference word written over APB while its packet is being sent may appear
in the packet with its old or its new value.

The bank is cleared behind the read, all 1,024 words, also those beyond the
slot's length. A later boundary reuses it only once it is read out and
cleared (see Slot boundaries and banks).

Bin maps and zoom histograms
----------------------------

Every slot has a bin map, which decides the bin that an event takes. The
map lets a histogram use wider bins, so that fewer words cover the whole
range, and lets it give part of its bins to a window of narrow bins around a
target. With the map at its reset value (all fields zero) an event's bin is
``evt_bin_i[c]`` and ``evt_fine_i[c]`` is ignored, so the block behaves as
described in the sections above.

An event's time is the 15-bit value t = {``evt_bin_i[c]``,
``evt_fine_i[c]``} in units of 62.5 ps. The map has four fields:

.. list-table::
   :header-rows: 1

   * - field
     - values
     - meaning
   * - coarse width k
     - 0 to 3
     - coarse bins of 500 ps x 2^k; the coarse bin of t is
       ``evt_bin_i[c] >> k``
   * - zoom z
     - 0 or 1
     - a fine region follows the coarse region
   * - fine width f
     - 0 to 3
     - fine bins of 62.5 ps x 2^f
   * - window start W
     - 0 to 32,767
     - start of the fine region in units of 62.5 ps, with its low f bits
       taken as zero

For a slot of length L bins the map gives B = 4,096 >> k coarse bins and,
with zoom on, F = L - B fine bins when L > B and none otherwise. The event's
bin is:

* B + ((t - W) >> f), when z is 1, t >= W and (t - W) >> f < F;
* the coarse bin ``evt_bin_i[c] >> k`` in every other case.

The bin then takes the place of ``evt_bin_i[c]`` in acceptance condition 4,
so an event whose bin is not below L is rejected for range, and in the
counting of an accepted event. Bins 0 to B - 1 (or to L - 1 when B >= L)
form the coarse region and bins B to L - 1 the fine region. Because W is a
multiple of 2^f and every coarse edge a multiple of 2^(k+3), every fine bin
lies inside one coarse bin. Coarse bins that the window overlaps get no
events from inside it. A fine region may reach past t = 32,767, and its bins
there stay empty. Examples:

.. list-table::
   :header-rows: 1

   * - L
     - k
     - z
     - f
     - histogram
   * - 4,096
     - 1
     - 1
     - 0
     - 2,048 bins of 1 ns over the range and 2,048 bins of 62.5 ps over a
       128-ns window from W
   * - 1,024
     - 2
     - 0
     - any
     - 1,024 bins of 2 ns over the whole range
   * - 1,024
     - 0
     - 1
     - any
     - B = 4,096 >= L, so no fine region; bins 0 to 1,023 of 500 ps and
       every later event rejected for range

The map is written in ``CH_BIN_MAP[c]``, one register per channel, so that
one write changes all four fields together. The low f bits of the window
field are stored as zero. The register is not a shadow register: a write
that completes in cycle t is in force for every boundary of that channel
whose slot start is in cycle t + 1 or later, and for none before, without a
commit. ``COMMIT`` neither takes nor needs it, and a write to it commits no
other register. ``CH_ACTIVE_MAP[c]`` shows the map of the channel's current
slot: a read that completes in cycle r shows the map of the latest slot whose
slot start is in cycle r - 3 or earlier, and a slot start in cycles r - 2 to r
may or may not be shown yet. The event in a boundary cycle is mapped with the new slot's map. Reset
sets both registers to zero.

Every beat of a packet carries the map that its slot was accumulated with in
``m_axis_tuser[36:17]`` (see Readout stream), as the packet's length is the
slot's length.

The reference store holds a channel's reference in the coarse layout:
reference word ``1024c + w`` holds the reference bins of coarse bins 4w to
4w + 3, so a change of k needs a new reference, which software loads before
it writes the map. The beat of word w in the coarse region (4w < B, or every
word with zoom off or F = 0) carries reference word ``1024c + w`` as without
a map. The beat of a word in the fine region carries, for each of its four
fine bins, the reference bin of the coarse bin that contains the start of
the fine bin. Fine bin ``j = b - B`` of histogram bin b starts at time
``s = W + j * 2^f``, and its reference bin is lane ``(s >> (k + 3)) mod 4``
of reference word ``1024c + (s >> (k + 5))``. A fine bin that starts at or
past the end of the range (s >= 32,768) has reference bin zero. The four
fine bins of one word lie in one or two reference words, so the readout
reads one or two reference words for a fine beat, and none when all four fine
bins start past the end of the range. Of two, the word of the beat's first
fine bin is read first. The reference word state of a fine
beat is the highest state code of the reference words read for it (clean 0,
corrected 1, uncorrectable 2, poisoned 3), and clean when none was read.
Every reference word read for a beat is decoded and logged as described under
Readout stream, so one corrupted reference word can be logged once for each
beat that reads it. With ``m_axis_tready`` held high the engine sends one beat
per cycle wherever a beat needs at most one reference read. A beat that
needs two reads can add one cycle, because the readout reads at most one
reference word per cycle.

Bank rotation
-------------

Besides the accumulate and readout banks, every bank has one of the roles
testing, ready or retired. A bank has exactly one role at any time, and a
bank in testing is accessed by the march engine alone. Roles are visible in
``BANK_STATE``.

While rotation is enabled (``TEST_CTRL.rotation``), a bank is ready and the
pace allows it (see Power gating of idle spares), the rotation controller arms
one bank in service. The banks in service are the
accumulate and readout banks of every channel. It arms the bank in service
whose last completed test is oldest (largest ``ROT_STATUS.tests_done -
test_seq`` modulo 65,536, then lowest bank number), except that a bank that
has had an uncorrectable error since its last test (``BANK_STATE.suspect``) or
a power error in service (``BANK_POWER.suspect``) goes first. The ages and roles are taken as they stood up to four cycles
earlier. A bank that enters service by an exchange in cycle t is not armed
before cycle t+6, the first cycle in which ``ROT_STATUS`` can show it armed.
The armed bank stays armed, across the boundaries of its channel too, until
it is exchanged. A bank that becomes suspect meanwhile does not take its
place, and goes first at the next arming that sees it suspect. Turning
rotation off drops the arming. An idle armed bank can be exchanged in its
first armed cycle, so ``ROT_STATUS`` may show it armed for one cycle only.

The armed bank is exchanged in the first cycle in which all of the following
hold:

* it is exchangeable: the readout bank of a channel whose current slot is
  enabled, or either bank of a channel whose current slot is disabled (a
  channel before its first boundary counts as disabled);
* it is idle: not draining, read out and cleared, and no packet of it is
  waiting or in progress;
* its channel has no boundary in that cycle.

An armed readout bank is idle for the exchange from the cycle after the one
in which a boundary would first take it, so a boundary in that cycle takes it
and it stays armed.

An accumulate bank that is armed is therefore exchanged after its channel's
next boundary, once its slot has been read out and cleared. In the exchange,
the spare chosen for the arming (see Pace and spare choice) takes the armed
bank's role and owner, is marked read out and cleared, and the armed bank
goes to testing. Of two ready spares the one whose test passed first is
therefore used first, so neither waits longer than the other. The choice
takes up to four cycles, so a bank that passes its test in cycle t is
exchanged no earlier than cycle t+6. An exchange may take place in a boundary
cycle of another channel. At most one exchange
takes place per cycle.

While rotation is off, no bank is armed and no test starts, a retest
included. A test in progress runs to its end, and its bank becomes ready or
goes to the allocator as usual. A repaired bank waiting for its retest stays
under test on its engine and is retested once rotation is on again.

Two march engines test banks, so that both spares can be under test at once
and the retention pause of one test overlaps the march of the other. Banks in
testing wait in one queue, in the order in which they entered testing (the
spares of the role assignment at boot in increasing bank number). No test
starts before ``boot_done_o`` is high. Whenever an engine is free and the
queue is not empty, the head of the queue starts on that engine, engine 0
first when both are free. A bank under test is accessed by its own engine
alone. Each engine latches the march program in force when its test starts,
so after a commit the two tests in flight can run different programs, and
each engine keeps its own fail log. ``BANK_STATE`` shows which banks are under
test and on which engine.

A bank that passes is cleared and becomes ready, and its ``test_seq`` is set
to the new value of ``ROT_STATUS.tests_done``. When both engines pass in the
same cycle, the lower bank number is counted first. A failing test is
logged as ``march_fail`` at its first failing compare. When the test ends, the
bank is repaired and tested again on the same engine, or retired (``retire``
is logged), as described under word repair. The allocator takes failed tests one at a time, in the order in
which they ended, engine 0 first when both end in the same cycle. An engine
whose failed test waits for the allocator holds its bank and fail log and
starts no other test. When no bank is ready or in testing, rotation stops,
the no-spare alarm is raised and ``no_spare`` is logged once, and
histogramming continues on the remaining banks.

Configuration and commit
------------------------

The per-channel configuration (``CH_CFG``) and the global test configuration
(``TEST_CTRL``, ``SCRUB_INTERVAL``, ``MARCH_CTRL``, ``TTE_CTRL``,
``MARCH_ELEM``, ``TTE_ELEM``, ``PWR_CTRL``, ``PWR_PACE``, ``PWR_TIMEOUT``,
``WRAP_MODE``, ``WRAP_DEADLINE``, ``WRAP_GRANT_TIMEOUT``) are shadow
registers. Writing them changes
nothing in operation until a commit. Writing ``COMMIT`` with a channel mask
marks those channels pending (``COMMIT_PENDING``). Each pending channel takes
its ``CH_CFG`` at its own next boundary, and the global values are put in
force at the next boundary of the lowest channel in the mask. A commit with
an empty mask has no effect. Engines latch the global values only between
bank tests, segments or scrub reads, and the wrapper test controller at the
start of each request to a wrapper.

An APB write that completes in cycle c (``psel_i``, ``penable_i`` and
``pready_o`` high) is seen by every boundary whose slot start is in cycle
``c + 1`` or later, and by none before. This holds for the commit and for the
shadow values: a boundary applies the shadow values as they stand after every
write seen by it. A commit that no boundary has seen yet stays pending, and
its bit in ``COMMIT_PENDING`` clears two cycles after the slot start of the
boundary that applies it. A channel that is committed again while pending
stays pending until a boundary has seen the latest commit, so a commit in the
cycle of a slot start or the one after keeps the channel pending for one
more boundary. ``STATUS.global_pending`` shows a global commit that has not
yet been applied. A new commit while one is pending replaces the global
values that will be put in force and keeps the lowest channel of the first
mask.

Registers
---------

The register file is 32 bits wide at byte addresses with a 12-bit
``paddr_i``. Every access has exactly one wait state, so it completes in the
third cycle of ``psel_i`` (setup, then two access cycles), except ``REF_CMD``,
which waits until the store has taken it, and writes to ``ALARM_STATUS``,
``IRQ_STATUS``, ``FIFO_POP`` and ``COUNT_CLEAR``, which have five wait states
so that their effect is visible to the next access.
``pstrb_i`` selects the bytes written; unselected bytes keep their value, and
for command and clear registers they count as zero. Reads of write-only
registers and of unused bits return zero. ``pslverr_o`` is raised, and the
access has no effect, for:

* an address that is not in the map below or in the wrapper registers
  (``0x9F0``, ``0x9F4`` and ``0xA00`` to ``0xAFF``, see Wrapper registers);
* a write to a read-only register, except in the blocks of absent wrappers;
* ``REF_CMD`` before the reference store clear has finished, with both or
  neither command bit set, or with ``REF_ADDR`` outside the reference store;
* a ``CH_CFG`` write whose value after the byte strobes has length code 3;
* a ``MARCH_ELEM`` or ``TTE_ELEM`` write of a non-pause element with an
  operation count of 0 or 7 after the byte strobes.

Access types: RO read-only, RW read-write, WO write-only, W1C write 1 to clear,
SH a shadow register (RW, applied by a commit). Per-channel and per-bank
registers exist only for channels and banks that exist in the build; the rest
of their range is unmapped. ``ROW_MAP`` has one word for every two banks, so
it has ``NumBanks / 2`` words. ``BOOT_RETIRED1`` exists in every build.
All eight wrapper blocks are mapped in every build.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - reset
     - fields
   * - 0x000
     - ``ID``
     - RO
     - 0x50435331
     - identification
   * - 0x004
     - ``BUILD``
     - RO
     - see fields
     - [7:0] channels, [15:8] banks, [23:16] spares, [31:24] version
       (major in [31:28], minor in [27:24], 0x10 for version 1.0)
   * - 0x008
     - ``STATUS``
     - RO
     - see fields
     - [0] init_done, [1] no_spare (no bank ready or in testing),
       [2] global_pending, [11:8] ready banks, [15:12] banks in testing,
       [21:16] retired banks
   * - 0x00C
     - ``TEST_CTRL``
     - SH
     - 0x1
     - [0] rotation enable, [1] transparent test enable, [2] scrub enable
   * - 0x010
     - ``COMMIT``
     - WO
     - 0
     - [NumChannels-1:0] channel mask
   * - 0x014
     - ``COMMIT_PENDING``
     - RO
     - 0
     - [NumChannels-1:0] per channel
   * - 0x018
     - ``SCRUB_INTERVAL``
     - SH
     - 0x400
     - [23:0] cycles between scrub reads, values below 16 act as 16
   * - 0x01C
     - ``MARCH_CTRL``
     - SH
     - 0x7F07
     - [3:0] index of the last element, [14:8] background mask
   * - 0x020
     - ``TTE_CTRL``
     - SH
     - 0x306
     - [3:0] index of the last element, [14:8] background mask
   * - 0x024
     - ``ACTIVE_TEST_CTRL``
     - RO
     - 0x1
     - ``TEST_CTRL`` in force
   * - 0x028
     - ``ACTIVE_MARCH_CTRL``
     - RO
     - 0x7F07
     - ``MARCH_CTRL`` in force
   * - 0x02C
     - ``TTE_STATUS``
     - RO
     - 0
     - [7:0] segment under test, [8] segment locked, [31:16] sweeps completed
   * - 0x030
     - ``SCRUB_STATUS``
     - RO
     - 0
     - [13:0] next address, [31:16] write-backs done
   * - 0x034
     - ``BOOT_STATUS``
     - RO
     - 0
     - [2:0] boot phase, [3] boot test run, [4] boot done
   * - 0x038
     - ``BOOT_FUSE``
     - RO
     - 0
     - [7:0] fuse records loaded, [15:8] fuse records refused
   * - 0x03C
     - ``BOOT_REPAIR``
     - RO
     - 0
     - [7:0] rows repaired by soft repair, [15:8] banks repaired from the
       CAM, [23:16] banks retired at boot
   * - 0x080
     - ``PWR_CTRL``
     - SH
     - 0x2
     - [0] gate ready spares, [1] switch off retired banks
   * - 0x084
     - ``PWR_PACE``
     - SH
     - 0
     - [15:0] least time between two armings in units of 1,024 cycles, 0 none
   * - 0x088
     - ``PWR_TIMEOUT``
     - SH
     - 0x400
     - [15:0] power handshake timeout in cycles, values below 16 act as 16
   * - 0x08C
     - ``ACTIVE_PWR_CTRL``
     - RO
     - 0x2
     - ``PWR_CTRL`` in force
   * - 0x040 + 4c
     - ``CH_CFG[c]``
     - SH
     - 0x5
     - [0] enable, [2:1] length (0: 1,024, 1: 2,048, 2: 4,096 bins)
   * - 0x100 + 4e
     - ``MARCH_ELEM[e]``
     - SH
     - default program
     - march element e, 0 to 15, format below
   * - 0x140 + 4e
     - ``TTE_ELEM[e]``
     - SH
     - default program
     - transparent test element e, 0 to 15
   * - 0x180
     - ``REF_ADDR``
     - RW
     - 0
     - [13:0] reference word address
   * - 0x184
     - ``REF_WDATA0``
     - RW
     - 0
     - write data bits 31:0
   * - 0x188
     - ``REF_WDATA1``
     - RW
     - 0
     - [15:0] write data bits 47:32
   * - 0x18C
     - ``REF_CMD``
     - WO
     - 0
     - [0] write, [1] read; waits until done
   * - 0x190
     - ``REF_RDATA0``
     - RO
     - 0
     - read data bits 31:0
   * - 0x194
     - ``REF_RDATA1``
     - RO
     - 0
     - [15:0] read data bits 47:32, [22:16] check bits as read
   * - 0x198
     - ``REF_RSTATUS``
     - RO
     - 0
     - [1:0] word state, [14:8] syndrome
   * - 0x1A0
     - ``BOOT_CYCLES``
     - RO
     - 0
     - boot time in cycles
   * - 0x1A4
     - ``BOOT_RETIRED0``
     - RO
     - 0
     - bit b set when bank b was retired at boot, banks 0 to 31
   * - 0x1A8
     - ``BOOT_RETIRED1``
     - RO
     - 0
     - bit b - 32 set when bank b was retired at boot, banks 32 and 33
   * - 0x200 + 4b
     - ``BANK_STATE[b]``
     - RO
     - initial roles
     - [2:0] role, [7:4] owner, [8] draining, [9] queued, [10] cleared,
       [11] suspect, [12] armed, [13] under test, [14] march engine of
       the test, [31:16] test_seq
   * - 0x300
     - ``ROT_STATUS``
     - RO
     - 0
     - [5:0] armed bank, [6] armed, [7] no_spare (no bank ready or in
       testing), [13:8] chosen spare, [14] a spare is chosen, [31:16]
       tests_done
   * - 0x310
     - ``PACE_STATUS``
     - RO
     - 0
     - [25:0] pace in force in cycles, 0 none
   * - 0x314
     - ``PACE_SLOT``
     - RO
     - 0
     - [25:0] measured slot length in cycles, saturating, [31] measured
   * - 0x320
     - ``PWR_GATINGS``
     - RO
     - 0
     - rising power requests, saturating
   * - 0x324
     - ``PWR_WAKES``
     - RO
     - 0
     - falling power requests, saturating
   * - 0x328
     - ``PWR_WAKE_FAILS``
     - RO
     - 0
     - failed wake checks, saturating
   * - 0x32C
     - ``PWR_ERRORS``
     - RO
     - 0
     - power errors, saturating
   * - 0x340 + 4b
     - ``BANK_POWER[b]``
     - RO
     - 0
     - [1:0] power state, [2] mode (retention), [3] fault, [4] suspect after
       a power error in service, [5] chosen spare, [6] waking, [9:8] what the
       rotation asks (0 on, 1 retained, 2 off)
   * - 0x400 + 32c
     - ``CH_ACCEPTED[c]``
     - RO
     - 0
     - accepted events
   * - 0x404 + 32c
     - ``CH_REJ_NOSLOT[c]``
     - RO
     - 0
     - events rejected, no slot
   * - 0x408 + 32c
     - ``CH_REJ_DISABLED[c]``
     - RO
     - 0
     - events rejected, disabled
   * - 0x40C + 32c
     - ``CH_REJ_NOBANK[c]``
     - RO
     - 0
     - events rejected, no bank
   * - 0x410 + 32c
     - ``CH_REJ_RANGE[c]``
     - RO
     - 0
     - events rejected, bin out of range
   * - 0x414 + 32c
     - ``CH_POISON_HITS[c]``
     - RO
     - 0
     - accepted events on uncorrectable or poisoned words
   * - 0x418 + 32c
     - ``CH_OVERRUNS[c]``
     - RO
     - 0
     - dropped slots
   * - 0x41C + 32c
     - ``CH_STATE[c]``
     - RO
     - see fields
     - [0] in slot, [1] enable, [3:2] length, [4] has accumulate bank,
       [13:8] accumulate bank, [31:16] slot sequence number; after reset
       [4] is 1 and [13:8] is 2c
   * - 0x600
     - ``ALARM_STATUS``
     - W1C
     - 0
     - sticky alarm bits, table below
   * - 0x604
     - ``ALARM_ENABLE``
     - RW
     - 0x7FF
     - alarm bits that drive ``fault_o``
   * - 0x608
     - ``IRQ_STATUS``
     - W1C
     - 0
     - sticky interrupt bits, table below
   * - 0x60C
     - ``IRQ_ENABLE``
     - RW
     - 0
     - interrupt bits that drive ``irq_o``
   * - 0x610
     - ``FAULT_FORCE``
     - RW
     - 0
     - [0] sets the forced alarm bit every cycle while 1
   * - 0x614
     - ``FIFO_STATUS``
     - RO
     - 0x100
     - [5:0] entries, [8] empty, [9] full
   * - 0x618
     - ``FIFO_LOST``
     - RO
     - 0
     - reports lost, saturating
   * - 0x61C
     - ``FIFO_HEAD``
     - RO
     - 0
     - [3:0] class, [9:4] memory, [23:10] word address, [30:24] syndrome,
       [31] valid
   * - 0x620
     - ``FIFO_POP``
     - WO
     - 0
     - [0] removes the head
   * - 0x624
     - ``COUNT_CLEAR``
     - WO
     - 0
     - [15:0] clears the counters of these classes
   * - 0x640 + 4k
     - ``ERR_COUNT[k]``
     - RO
     - 0
     - reports of class k, saturating, k 0 to 15
   * - 0x680 + 4k
     - ``ERR_THRESH[k]``
     - RW
     - 0
     - [15:0] threshold of class k, 0 disables
   * - 0x700
     - ``FI_BANK_SEL``
     - RW
     - 0
     - [5:0] bank, [25:16] word
   * - 0x704
     - ``FI_BANK_MASK0``
     - RW
     - 0
     - bits 31:0 to flip
   * - 0x708
     - ``FI_BANK_MASK1``
     - RW
     - 0
     - [22:0] bits 54:32 to flip
   * - 0x70C
     - ``FI_BANK_ARM``
     - RW
     - 0
     - [0] write injection armed, [1] read injection armed
   * - 0x710
     - ``FI_REF_SEL``
     - RW
     - 0
     - [13:0] reference word
   * - 0x714
     - ``FI_REF_MASK0``
     - RW
     - 0
     - bits 31:0 to flip
   * - 0x718
     - ``FI_REF_MASK1``
     - RW
     - 0
     - [22:0] bits 54:32 to flip
   * - 0x71C
     - ``FI_REF_ARM``
     - RW
     - 0
     - [0] write injection armed, [1] read injection armed
   * - 0x800 + 4k
     - ``CAM_ENTRY[k]``
     - RO
     - 0
     - [0] valid, [6:1] bank, [25:16] word, k 0 to 15
   * - 0x840
     - ``CAM_STATUS``
     - RO
     - 0x10
     - [4:0] free entries
   * - 0x880 + 4k
     - ``ROW_MAP[k]``
     - RO
     - 0
     - row-repair table of bank 2k in [15:0] and bank 2k+1 in [31:16],
       entry 0 of each bank in its lower byte, format below
   * - 0x900 + 4c
     - ``CH_BIN_MAP[c]``
     - RW
     - 0
     - bin map of channel c, in force from its next boundary without a
       commit: [1:0] coarse width k, [4] zoom, [9:8] fine width f,
       [30:16] window start W, whose low f bits are stored as zero
   * - 0x940 + 4c
     - ``CH_ACTIVE_MAP[c]``
     - RO
     - 0
     - bin map of channel c's current slot, fields as in ``CH_BIN_MAP``

Bank roles in ``BANK_STATE.role``: 0 accumulate, 1 readout, 2 testing,
3 ready, 4 retired. ``BANK_STATE.owner`` is meaningful for accumulate and
readout banks.

The boot registers follow the boot controller while boot runs, and hold their
values from the cycle in which ``BOOT_STATUS.done`` reads 1 until reset. Boot
phases in ``BOOT_STATUS.phase``: 5 power, 0 initialization clear, 1 fuse
load, 2 boot test, 3 role assignment, 4 done, in the order they run. ``BOOT_CYCLES`` counts the cycles from the
first cycle after reset up to and including the cycle before ``boot_done_o``
rises.

Each byte of ``ROW_MAP`` is one entry of the row-repair table. Entry s of a
bank maps a row of that bank to its spare row 32 + s.

.. list-table::
   :header-rows: 1

   * - bits
     - field
     - meaning
   * - 4:0
     - row
     - logical row mapped to the spare row
   * - 5
     - source
     - 0 loaded from a fuse record, 1 soft repair at boot
   * - 6
     - valid
     - the entry maps its row
   * - 7
     - bad
     - the spare row is bad and is never used; valid is then 0, and row
       and source keep their last values

Program elements
----------------

``MARCH_ELEM`` and ``TTE_ELEM`` share one format. All 32 bits are stored and
read back as written.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 0
     - address order: 0 up, 1 down
   * - 1
     - addressing: 0 fast column (consecutive words), 1 fast row
   * - 2
     - pause element
   * - 3
     - run in the first enabled background only
   * - 6:4
     - operation count, 1 to 6 (not a pause element)
   * - 7 + 2i
     - operation i: 1 write, 0 read
   * - 8 + 2i
     - operation i: 1 inverse of the background, 0 background
   * - 31:7
     - pause length in cycles (pause element)

A word address holds the row in bits 9:5 and the column in bits 4:0. With
fast column the element visits words 0, 1, 2 and so on. With fast row it
visits the column-major order 0, 32, 64 and so on up to 992, then 1, 33, and
so on. Down reverses either order.

The march engine runs elements 0 to ``MARCH_CTRL`` last, once for each
background enabled in the mask, in increasing background number. Background
0 is solid zero, and background k (1 to 6) has bit i equal to bit k-1 of i,
that is groups of 1, 2, 4, 8, 16 and 32 bits. Every operation applies to all
55 bits with ECC bypassed. A read compares with the background or its
inverse. A pause element issues nothing for its length in cycles, and a pause
of length 0 takes no time. The first-background bit applies to pause elements
too. With an empty background mask the test consists of the clear alone and
passes. At the end of a passing test the bank is cleared in increasing word
order.

The march engine issues one bank operation in every cycle of a test, with no
idle cycle between operations, words, elements or backgrounds. A run of an
element of n operations therefore takes 1,024 n cycles, a pause element
takes exactly its length, and the clear of a passing test takes 1,024 cycles
at one write per cycle. The start of a test and its verdict add a few
cycles more.

In a transparent program a word holds one of two test states: its content
before the test (the corrected word of the copy, all 55 bits) XOR the
transparent background, or its content XOR the transparent inverse. A write of
the background or of the inverse writes that state, and a read compares with
it. The transparent program runs elements 0 to ``TTE_CTRL`` last once for each
background enabled in the ``TTE_CTRL`` mask, in increasing background number,
and the first-background bit applies as in the march program.

Every transparent test pattern has even weight. Transparent background k is
march background k, with bit 54 inverted where the march background has odd
weight (backgrounds 1, 2, 3, 5 and 6). Its inverse is the transparent
background with every bit inverted except check bit (k + 1) mod 7, which is
word bit 48 + (k + 1) mod 7. Background 0 is zero, so its background state is
the content itself and a write of the background restores the word. The
patterns, as 55-bit values with bit 54 on the left, and their syndromes are:

.. list-table::
   :header-rows: 1

   * - background
     - background pattern
     - syndrome
     - inverse pattern
     - uninverted check bit
     - syndrome
   * - 0
     - 0x00000000000000
     - 0x00
     - 0x7DFFFFFFFFFFFF
     - 1
     - 0x7E
   * - 1
     - 0x6AAAAAAAAAAAAA
     - 0x4E
     - 0x11555555555555
     - 2
     - 0x36
   * - 2
     - 0x0CCCCCCCCCCCCC
     - 0x3C
     - 0x7B333333333333
     - 3
     - 0x48
   * - 3
     - 0x30F0F0F0F0F0F0
     - 0x74
     - 0x5F0F0F0F0F0F0F
     - 4
     - 0x18
   * - 4
     - 0x00FF00FF00FF00
     - 0x72
     - 0x5F00FF00FF00FF
     - 5
     - 0x2E
   * - 5
     - 0x3F0000FFFF0000
     - 0x71
     - 0x00FFFF0000FFFF
     - 6
     - 0x4D
   * - 6
     - 0x3FFFFF00000000
     - 0x03
     - 0x410000FFFFFFFF
     - 0
     - 0x7E

Every syndrome in the table is nonzero, of even weight and none of the 14
address columns, except that of background pattern 0, which is zero. The
engine tests only words whose copy read clean, so every test state other than
the content itself decodes uncorrectable when it is read at its own address
and when it is read through an address that differs from its own in one bit,
as the chapter on the error-correcting code shows under transparent test
states. The destructive
march of the banks keeps the full march backgrounds and their complements.

The default march program (the reset value) is March C- over all seven
backgrounds, with a retention pause of 42,500 cycles (100 us at 425 MHz)
after each of the two solid data states. The pauses run in the first
background only, so every cell of the bank holds all zeros, and then all
ones, for at least 42,500 cycles without access before it is read.

.. list-table::
   :header-rows: 1

   * - element
     - value
     - meaning
   * - 0
     - 0x00000090
     - up, write background
   * - 1
     - 0x0053020C
     - pause of 42,500 cycles, first background only
   * - 2
     - 0x00000620
     - up, read background, write inverse
   * - 3
     - 0x0053020C
     - pause of 42,500 cycles, first background only
   * - 4
     - 0x00000320
     - up, read inverse, write background
   * - 5
     - 0x00000621
     - down, read background, write inverse
   * - 6
     - 0x00000321
     - down, read inverse, write background
   * - 7
     - 0x00000010
     - up, read background
   * - 8 to 15
     - 0
     - unused

The default transparent program (``TTE_CTRL`` 0x306) is March C- over
backgrounds 0 and 1, with one retention pause of 42,500 cycles in the first
background while every word of the segment holds its inverse state (every
bit inverted except check bit 1). Background 1 makes neighbouring bits of a
word take different transitions, which a test of the content and its inverse
alone never does.

.. list-table::
   :header-rows: 1

   * - ``TTE_ELEM``
     - value
     - meaning
   * - 0
     - 0x00000090
     - up, write background
   * - 1
     - 0x00000620
     - up, read background, write inverse
   * - 2
     - 0x0053020C
     - pause of 42,500 cycles, first background only
   * - 3
     - 0x00000320
     - up, read inverse, write background
   * - 4
     - 0x00000621
     - down, read background, write inverse
   * - 5
     - 0x00000321
     - down, read inverse, write background
   * - 6
     - 0x00000010
     - up, read background
   * - 7 to 15
     - 0
     - unused

A march test finds a retention fault only if the cell leaks within the hold
that the program gives it. The default program holds each data state for
42,500 cycles, so a cell that keeps its value longer than that is not
detected by the march. Such a cell is left to in-line correction and the
error counters while its bank is in service.

Reference store access
----------------------

``REF_CMD`` accesses one reference word. A write stores
``{REF_WDATA1[15:0], REF_WDATA0}`` encoded at ``REF_ADDR``, in one store
operation. A read loads the decoded data into ``REF_RDATA0`` and
``REF_RDATA1``, the stored check bits into ``REF_RDATA1[22:16]`` and the word
state and syndrome into ``REF_RSTATUS``, and logs ``ref_ce`` or ``ref_ue`` if
the word has an error. The access holds ``pready_o`` low until the store has
taken it, at most 64 cycles for a read plus ten cycles.

Order on one reference word: every read returns the value of the last write
to that word that was granted before the read was granted. A read that has
waited fewer than 32 cycles is never granted while a write to that word is
waiting or in flight. Once a read has waited 32 cycles, no further write to
its word is granted until the read is granted, so the read can be granted
while such writes wait, and it returns the value from before them. An APB
write and any other write to the same word in the same cycle are ordered APB
first. A scrub write-back is dropped if any other write to its word was
waiting or in flight when the scrubber read the word, or was granted after
that read, so an APB write always wins over a scrub write-back.

Transparent test
----------------

While ``TEST_CTRL.tte`` is in force, the transparent test engine walks the
reference store one segment of 64 words at a time, in increasing segment
order, and starts again at segment 0 after the last one. The engine latches
the transparent program between segments. For each segment it:

1. locks the segment;
2. reads every word once, decodes it, logs ``ref_ce`` or ``ref_ue`` for an
   error it finds, and keeps the corrected word (an uncorrectable word as
   read) in a 64-word buffer;
3. runs the transparent program over the segment twice, first with writes
   and pauses suppressed to compress the expected reads into a predicted
   signature, then on the raw words to compress the actual reads into a MISR;
4. compares the two signatures after the last test read, and logs a
   ``signature`` report (memory 63, address of the segment's first word) on a
   mismatch, which raises the alarm;
5. writes back from the buffer, in word order, every word whose copy read
   was clean or corrected and every word that APB wrote while the segment was
   locked, and unlocks the segment.

A word whose copy read was not clean (corrected or uncorrectable) is passed
over in steps 3 and 4: the engine neither writes it nor compresses its reads,
because through a decoder fault its writes could reach a word of another
segment, which is not locked. A word read through the wrong address decodes
as corrected or uncorrectable. A corrected word is written back corrected. A
word whose copy read was uncorrectable or poisoned is not written back unless
APB wrote it while the segment was locked, and keeps in memory exactly what
the copy read, because no other client writes a locked word. Through a
decoder fault from word A onto word B of another segment, the write-back of
A's buffered word would land in B's cell with B's old content and B's own
fold, and undo an APB write to B without any error on a later read of B.
A word that is written back through such a fault carries A's fold, so a
later read of B decodes it uncorrectable.

While a segment is locked, a read of one of its words by any other client
returns the buffered word once the engine has read that word, and the memory
word before, so no such read returns a test state. A read of another address
that a decoder fault sends into the locked segment reaches the cell itself,
which can hold a test state. Every test state decodes uncorrectable at its own
address and through an address that differs in one bit, so that read is
reported uncorrectable and never returns test data as clean or corrected.
This holds for a read that reaches one cell. A decoder fault that reaches two
cells at once returns a combination of both words (their AND or OR), which
the code does not always flag, whether one of the cells holds a test state or
a live word, so such a read can return wrong data as clean or corrected. The
transparent test reports such a fault when it tests either segment. An
APB write to a locked word goes to the buffer and reaches the memory through
the write-back, or directly once the write-back has passed the word, and is
never lost. After a segment the store holds exactly what it held before,
except that corrected errors are written back corrected and APB writes are
applied. ``TTE_STATUS`` shows the segment under test and the sweeps
completed.

Patrol scrubber
---------------

While ``TEST_CTRL.scrub`` is in force, the scrubber reads one reference word
every ``SCRUB_INTERVAL`` cycles, counted from the grant of its previous read,
so the schedule slips while the store is busy, in increasing address order, wrapping at the
end of the store. A corrected word is written back corrected through a
conditional write, which is dropped when any other write to that word was
waiting or in flight at the scrubber's read or was granted after it, or when
the word's segment is locked by the transparent test. A write-back that is
done is logged as ``scrub_fix``. The read itself logs ``ref_ce`` or ``ref_ue``
like any other. ``SCRUB_STATUS`` shows the next address and the write-backs
done.

Word repair
-----------

A bank that fails its test is repaired when its fail log has not overflowed
and its distinct failing words fit in the free CAM entries. Each failing word
then gets one entry (bank and word), a ``repair`` report is logged for it, and
the bank is tested again with the repair in place. A bank that passes the
retest becomes ready. A bank that fails the retest, or whose failing words do
not fit, is retired and its entries are freed. Reads of a repaired word return
the entry's data and writes update the entry, for every engine. Write and read
injection apply to repaired words as to any other. Entries are shown in
``CAM_ENTRY`` and ``CAM_STATUS``. A freed entry reads with its valid bit
clear and its last bank and word.

Row repair and boot
-------------------

Bank rows
~~~~~~~~~

Each bank holds 1,088 physical words in 34 rows of 32 words. A row is the 32
words that share the upper address bits, so logical word ``w`` lies in row
``w / 32``. Rows 0 to 31 hold the logical bank, and rows 32 and 33 are the
bank's spare rows 0 and 1. Engines, the readout stream and software see the
logical 1,024-word bank only.

The row-repair table has two entries per bank, one per spare row:

.. list-table::
   :header-rows: 1

   * - field
     - meaning
   * - ``row``
     - logical row mapped to this spare row (5 bits)
   * - ``source``
     - 0 loaded from a fuse record, 1 soft repair at boot
   * - ``valid``
     - the entry maps ``row``
   * - ``bad``
     - the spare row itself is faulty and is never used

An access to logical row ``x`` goes to spare row ``s`` when entry ``s`` is
valid, not bad and holds ``x``, and to physical row ``x`` otherwise. The two
entries of a bank never map the same row. The word-repair CAM is looked up on
the logical word and takes precedence, so a word in the CAM is never read
from or written to either row. Bank write and read injection select the
logical word. The bank port latencies are the same for mapped rows. The table
is written only during boot and is cleared by reset. ``ROW_MAP`` shows it.

Fuse records
~~~~~~~~~~~~

The fuse macro holds one 16-bit record per spare row, for bank ``b`` and
spare ``s`` at fuse word ``2b + s``, so the block reads words 0 to
``2 * NumBanks - 1``.

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 1:0
     - kind: 0 blank, 1 unused, 2 maps a row, 3 spare row bad
   * - 6:2
     - row
   * - 15:7
     - check

With payload ``p`` = bits 6:0 and fuse word address ``a`` (7 bits), the
check is ``{^p, ~^p, p ^ a}``: bit 15 is the parity of ``p``, bit 14 its
inverse, and bits 13:7 are ``p`` XOR ``a``. A record is good when its check
matches and its kind is not blank. The all-zero and all-one words fail the
check at every address, because bits 15 and 14 of a good record always
differ. A record read from another address fails, because bits 13:7 depend on
the address. A stuck fuse address or data line, or an unpowered fuse block,
therefore shows as fuse errors and never as a repair in the wrong place. Fuse
words that hold no repair must be programmed with the unused kind. The
register header gives the encoder as ``PCS_FUSE_RECORD``.

Records are loaded in word order. The outcome of a record, checked in this
order:

.. list-table::
   :header-rows: 1

   * - record
     - outcome
   * - check fails, or blank kind
     - fuse error (reason 1), entry unchanged, counted as refused
   * - unused
     - nothing, counted neither way
   * - spare row bad
     - entry ``s`` marked bad, counted as loaded
   * - maps row ``x``, spare 1, and entry 0 of the bank is valid with row ``x``
     - fuse error (reason 2), entry 1 unchanged, counted as refused
   * - maps row ``x``
     - entry ``s`` valid with row ``x``, source fuse, counted as loaded

Fuse port
~~~~~~~~~

``fuse_req_o`` rises with ``fuse_addr_o`` holding the word address, and both
hold until a cycle in which ``fuse_ack_i`` is high. ``fuse_data_i`` is taken
in that cycle. ``fuse_req_o`` falls in the next cycle and stays low for at
least one cycle before the next word. The macro may answer after any number
of cycles and must not raise ``fuse_ack_i`` while ``fuse_req_o`` is low; an
acknowledge in such a cycle is ignored. When 256 cycles pass with
``fuse_req_o`` high and no acknowledge, the request is dropped, a fuse error
with reason 3 is reported at that word's address, and the load ends. The
records loaded so far stay, later words are not read, and boot goes on. A
timeout counts in neither field of ``BOOT_FUSE``.

Boot sequence
~~~~~~~~~~~~~

Boot starts in the first cycle after reset and runs these phases, shown in
``BOOT_STATUS.phase``:

.. list-table::
   :header-rows: 1

   * - phase
     - name
     - work
   * - 5
     - power
     - every power acknowledge settles low, see Boot power phase
   * - 0
     - clear
     - every bank that came up is written with zero at all 1,088 physical
       words, whatever its role
   * - 1
     - fuse
     - fuse records are loaded into the table
   * - 2
     - test
     - the boot test with soft repair, only when ``boot_test_i`` is high at
       the end of the fuse load
   * - 3
     - assign
     - bank roles are assigned
   * - 4
     - done
     - ``boot_done_o`` is high

``boot_test_i`` is sampled once per boot, in the last cycle of the fuse
phase: the second cycle after the cycle in which the last fuse word is
acknowledged, or the cycle after the one in which the load times out (the
first cycle with ``fuse_req_o`` low after it). Its value in any other cycle
has no effect.

A reset in any phase restarts boot from the power phase, with the table, the CAM and
every boot register reset. ``BOOT_CYCLES`` counts the cycles from the first
cycle after reset to the last cycle before ``boot_done_o`` rises.

Boot test
~~~~~~~~~

Both march engines test the banks in bank order, each taking the next bank
when it is free, engine 0 first. A boot test runs the reset value of the march
program with its pause elements skipped, whatever the program registers hold.
The first test of a bank covers rows 0 to 31 as logical rows through the
table, so a mapped row is tested in its spare row, and each spare row that is
not in use (its entry not valid, or bad) as test row ``32 + s``. The test
rows of spare rows in use are stepped over: their cycles pass without an
access, so the order and timing of every other address stay the same, and a
row that a repair took out of service is never accessed again. Every row in
use is thus tested exactly once. The address orders extend to 34 rows: with fast-column
addressing the column counts fastest, with fast-row addressing the row
counts fastest, and a descending element visits the same addresses in reverse
order. Besides its word log, the engine records the set of failing rows, so a
whole failing row is seen even when its words overflow the 16-entry log. The
word log holds failing words of rows 0 to 31 only. A bank that passes has
been cleared by the engine. Failures are reported as march failures, as in
rotation.

A bank that fails gets soft repair, in this order:

1. A failing test row ``x`` below 32 whose entry ``s`` is in use means that
   spare row ``s`` failed: entry ``s`` is marked bad, and row ``x`` stays in
   the failing rows. A failing test row ``32 + s`` marks spare row ``s``
   bad.
2. When the failing logical rows fit in the bank's spare rows that are
   neither mapped nor bad, each row takes one, in ascending order of row and
   of spare, with source soft, and a ``repair`` report is logged per row
   (word address ``1024 + row``). The bank is then tested once more.
3. Otherwise the word log goes to the CAM as in Word repair: when the log has
   not overflowed and its words fit in the free entries, the words are
   allocated and the bank is tested once more. Otherwise the bank is retired.

The retest covers rows 0 to 31 through the table and the CAM. A bank that
passes it passes. A bank that fails it is retired, and CAM entries allocated
for it are freed. A bank retired at boot is reported as a retirement and
shown in ``BOOT_RETIRED``. A bank whose only failure was an unmapped spare row
is retested too, which clears it. The table stays as boot left it until the
next reset, also for a retired bank, and failures found in rotation go to the
CAM as before. A rotation test covers the spare rows in use through the
logical rows.

Role assignment
~~~~~~~~~~~~~~~

The banks that passed (every bank, when the boot test did not run) take the
roles in bank order. With ``P`` passing banks and
``L = min(NumChannels, P / 2)`` rounded down, the first ``2L`` passing banks
go to channels 0 to ``L - 1``, the lower of each pair as accumulate bank and
the upper as readout bank. The remaining passing banks become spares, ready
when the boot test ran and in testing otherwise. Channels ``L`` and above get
no bank. They reject the events of every enabled slot with reason "no bank",
report no overrun and never take part in rotation. When a channel gets no
bank or no spare remains, a ``no_spare`` report raises the no-spare alarm.
Without retirements the assignment is the initial assignment given under
Reset and initialization.

Boot registers
~~~~~~~~~~~~~~

``BOOT_FUSE`` counts the records loaded and refused, ``BOOT_REPAIR`` the rows
repaired by soft repair, the banks repaired from the CAM at boot and the
banks retired at boot. A bank counts as repaired from the CAM when its words
are allocated, also when its retest then fails and it is retired. All registers read and write normally during boot, so
software can follow the phases. ``ROW_MAP`` and ``BOOT_RETIRED`` give what is
needed to program fuses from a soft repair: a soft entry becomes a record
that maps its row, and a bad entry a record that marks its spare row bad.

Boot time
~~~~~~~~~

Without the boot test, boot takes the power phase (at least 1,024 cycles),
the clear (1,088 cycles) and the fuse load
(two cycles plus the macro's latency per word), and ends no earlier than the
reference clear. The boot test adds about 78,000 cycles per bank on each
engine (about 1.3 million cycles, 3.1 ms, for 34 banks at 425 MHz), plus
about 73,000 cycles per retest.

Power gating of idle spares
---------------------------

A ready spare has been tested and cleared and waits for an exchange, and a
retired bank is never used again. Both can be switched off by the SoC's power
controller, which owns the power switches and isolation cells of every bank.
The block asks for each bank's power through its own four-phase handshake and
never accesses a bank whose power is not confirmed, except a bank in service
whose power was lost (see Power errors).

Handshake
~~~~~~~~~

Each bank ``b`` has a request ``bank_pwr_req_o[b]``, a mode
``bank_pwr_ret_o[b]`` and an acknowledge ``bank_pwr_ack_i[b]``. The
acknowledge is asynchronous to ``clk_i`` and passes a two-flop synchronizer,
so a change at the pin is seen by the block two or three cycles later. The
state of a bank follows from the request and the synchronized acknowledge:

.. list-table::
   :header-rows: 1

   * - code
     - state
     - request
     - acknowledge
     - bank
   * - 0
     - on
     - low
     - low
     - may be accessed
   * - 1
     - entering
     - high
     - low
     - no access
   * - 2
     - off (retained or powered off)
     - high
     - high
     - no access
   * - 3
     - leaving
     - low
     - high
     - no access

The request changes only in a cycle in which the synchronized acknowledge
equals it, so a handshake always completes before the next one starts. A
wake asked for while a bank is entering waits for the acknowledge to rise and
then drops the request. ``bank_pwr_ret_o`` is high for retention (array kept,
periphery off) and low for full power-off. It is set in the cycle in which the
request rises and holds while the request or the acknowledge is high. The
power controller must raise the acknowledge only after the request has risen,
once the bank is off, and drop it only after the request has fallen, once the
bank is powered and isolation is released. A bank switched off without
retention loses its contents.

Reset drops every request and mode at its first edge. The power controller
may still finish a handshake that it saw before the reset.

Pace and spare choice
~~~~~~~~~~~~~~~~~~~~~

``PWR_PACE`` sets the least time between two armings in units of 1,024
cycles. The pace in force is:

* zero when ``PWR_PACE`` is zero, which keeps arming as soon as a spare is
  ready;
* otherwise the smaller of ``1024 * PWR_PACE`` cycles and the measured slot
  length, or ``1024 * PWR_PACE`` while no slot length has been measured.

The slot length is measured on the lowest-numbered channel whose current slot
is enabled (``CH_STATE.enable``, the enable in force before the slot start).
The slot start at which a channel's slot becomes enabled therefore does not
count, and its first measure is taken at its third slot start. It is the number of cycles from one slot start of that channel to
the next, taken at the second of them and held until the next one is taken.
When the lowest enabled channel changes, measuring restarts at its next slot
start, and the last measured length stays in force until then. The measure
is cleared by reset. ``PACE_STATUS`` shows the pace in force and
``PACE_SLOT`` the measured length.

The pace timer counts the cycles since the last arming, or since the cycle in
which ``boot_done_o`` rose, and is expired when it has reached the pace in
force. A bank is armed, as given under Bank rotation, only while the pace is
expired, except that a suspect bank (``BANK_STATE.suspect`` or
``BANK_POWER.suspect``) is armed without waiting for it. Arming needs a ready
spare without a power error, whatever its power state. The arming restarts
the timer. Each bank spends about 32 paces in service and two as a spare, so
every bank is tested about once per 34 paces. With the pace near one slot,
the rotation takes about 34 slots.

When a bank is armed, a spare is chosen for its exchange within four cycles:
of the ready spares without a power error, the one whose last test passed
first (largest ``tests_done - test_seq`` modulo 65,536, then lowest bank
number). The choice holds until the exchange, until the arming is dropped, or
until the chosen spare has a power error or fails its wake check, in which
case the next spare is chosen the same way. The exchange takes place as given
under Bank rotation, with the chosen spare in place of the lowest ready bank,
and only while the chosen spare is ready and on. ``ROT_STATUS`` and
``BANK_POWER.chosen`` show the choice.

Gating and wake
~~~~~~~~~~~~~~~

A ready spare is put into retention (request high, mode high) in a cycle in
which all of the following hold, with the configuration in force at the
start of the cycle:

* ``PWR_CTRL.gate_spares`` is in force and the pace is running (the pace in
  force is nonzero and not expired);
* the spare is not chosen, and no armed bank is waiting for a choice;
* the spare has been ready for at least four cycles and has no power error.

A retained spare stays retained while gating of spares is in force until it
is chosen. It is woken (request low) when it is chosen or when gating of
spares is turned off. A chosen spare is never gated, so a gating decision and
an exchange never take the same bank in one cycle.

A spare whose request has risen since its last test gets a wake check once it
is on again. It goes to testing (``BANK_POWER.waking`` stays set until the
check ends), waits for a march engine like any test, and the engine reads the
1,024 logical words once in increasing order through the row map and the CAM,
with ECC bypassed, against the cleared word. A passing check takes 1,033
cycles from its start on the engine to its end. A spare that passes is ready again, with its ``test_seq`` and
``ROT_STATUS.tests_done`` unchanged. If it is the chosen spare it serves the
arming that woke it, and otherwise it waits for the pace like any ready
spare. A spare that fails is counted in ``PWR_WAKE_FAILS``, its failure is
logged as ``march_fail`` at the first failing read, and it goes to the
allocator as any failed test does: its failing words are repaired from the CAM
and it is retested with the march program in force, or it is retired. The
next spare is then chosen, and woken if needed. While rotation is off no wake
check starts, as for any test. The exchange waits for the wake and its check,
and the armed bank stays in service meanwhile, so no accept cycle is lost.

A retired bank without a power error is switched off (request high, mode low)
when ``PWR_CTRL.gate_retired`` is in force and it has been retired for at
least four cycles. When gating of retired banks is turned off it is switched
on again, without a check, since a retired bank is never accessed.

``PWR_GATINGS`` counts the rising requests and ``PWR_WAKES`` the falling
requests, each once per handshake.

Power errors
~~~~~~~~~~~~

A power error is logged as class ``power`` (memory = bank, address 0,
syndrome = reason) and raises the power alarm within 16 cycles of the cycle in
which the timeout expires or in which the synchronized acknowledge changes.
Several errors in one cycle are all counted and reported, one per cycle, lowest
bank first, and the alarm bit is set from the first. Like any report, a power
report that finds the fail-address FIFO full is lost from the FIFO and counted
in ``FIFO_LOST``. A bank reports one power error until reset. After a power error the request of that bank stays as it
is until reset, and ``BANK_POWER.fault`` is set.

.. list-table::
   :header-rows: 1

   * - reason
     - case
   * - 1
     - the acknowledge did not rise within ``PWR_TIMEOUT`` cycles of a rising
       request
   * - 2
     - the acknowledge did not fall within ``PWR_TIMEOUT`` cycles of a falling
       request
   * - 3
     - the acknowledge rose while the bank was on
   * - 4
     - the acknowledge fell while the bank was off
   * - 5
     - the bank did not come up in the boot power phase

The timeout counts only from request edges, with the ``PWR_TIMEOUT`` in force
at the edge (values below 16 act as 16). A change of the synchronized
acknowledge while it equals the request is a spurious change (reasons 3 and
4). What follows depends on the bank's role when the error is seen:

.. list-table::
   :header-rows: 1

   * - role
     - outcome
   * - ready
     - retired at once; a chosen spare is replaced by the next one
   * - testing, held by a march engine
     - retired when its test or check ends, whatever the result, without CAM
       allocation
   * - testing, waiting for an engine or a retest
     - retired instead of starting
   * - accumulate or readout
     - accesses go on, because the request is low; the bank becomes suspect
       (``BANK_POWER.suspect``, set until reset), every packet read from it has the
       invalid-point flag set on its last beat (when the bank is suspect in
       any cycle from the cycle after its job is taken until its last beat is
       first presented, since a presented beat stays stable), it is armed at the next arming
       as a suspect bank, and it is retired, instead of going to testing, when
       it leaves service by an exchange
   * - retired
     - nothing more

Each retirement logs ``retire`` and raises the retire alarm within 16 cycles
of the decision. Like every retirement, a retirement for a power error frees
the bank's CAM entries, within four cycles of its ``retire`` report. The last spare lost this way stops rotation and raises the
no-spare alarm as under Bank rotation.

Boot power phase
~~~~~~~~~~~~~~~~

Boot starts with a power phase (``BOOT_STATUS.phase`` 5) before the clear,
with every request low. It ends in the first cycle in which the synchronized
acknowledge of every bank that has not failed has been low for 1,024
consecutive cycles (the reset value of ``PWR_TIMEOUT``). An acknowledge that
rises restarts the count when it falls again. An acknowledge already high at reset is seen as a rise two or three cycles
after it, and counts as its bank's one rise. A bank found dead does not
restart the count, which goes on over the remaining banks. The reference
store clear starts in the first cycle after reset, in parallel with the power
phase. A bank whose synchronized
acknowledge stays high for 1,024 consecutive cycles, or rises a second time in
the phase, did not come up: a power error with reason 5 is logged, its
request stays low until reset, and it is left out of the clear and the boot
test and retired at boot (``BOOT_RETIRED``, counted in ``BOOT_REPAIR``,
``retire`` logged at role assignment). Gating of retired banks is in force
after reset, so the banks retired at boot, other than those that did not come
up, are switched off from the cycle after role assignment. The power phase
takes at least 1,024 cycles, so boot without the boot test still ends with
the reference clear at 16 channels and at 4.

Outcomes that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - pace expiry and a suspect bank
     - the suspect bank is armed first
   * - arming and a retained first-finished spare
     - that spare is chosen and woken, and the exchange waits for its check
   * - gating decision and exchange
     - never on one bank; the chosen spare is never gated
   * - power error on the chosen spare seen (``BANK_POWER.fault``) in or
       before the cycle in which its exchange is due
     - no exchange; the spare is retired and the next one chosen
   * - power error on a spare seen after its exchange
     - the bank is in service and becomes suspect
   * - wake asked for while entering
     - the request falls after the acknowledge has risen
   * - gating of spares turned off while a spare is entering or leaving
     - the handshake completes, the spare is woken and checked
   * - gating turned on while a spare is woken or under its check
     - the check runs to its end, and the spare is gated again while the pace
       runs and it is not chosen
   * - commit of ``PWR_*`` and a gating decision in one cycle
     - the decision uses the values in force before the commit
   * - power error and test end in one cycle
     - the bank is retired, the verdict is ignored
   * - wake check failure and a power error on the same bank
     - the bank is retired
   * - reset in any handshake state
     - every request falls at the first reset edge; a late acknowledge is
       followed by the boot power phase

Memory wrappers
---------------

The peak detector's buffers sit outside the block. Each is placed inside a
memory wrapper, ``pcs_mem_wrapper``, which is delivered with the block and
runs on ``clk_i``. The wrapper holds a 1R1W array of ``Words`` words of
``Width`` data bits and one check bit, passes its user's read and write
ports to the array, and gives the block a test port on the memory test bus.
Inside the block the wrapper test controller serves the wrappers one at a
time with its own march and transparent test engines. The block parameters
describe every wrapper that is connected, and the wrapper reports its own
parameters in band, so a wrapper connected to the wrong port is refused
before its array is touched.

Wrapper parameters
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - parameter
     - range
     - meaning
   * - ``Words``
     - 64 to 4,096, a power of two
     - words of the array
   * - ``Width``
     - 8 to 64
     - data bits of a word
   * - ``RowWords``
     - a power of two, 1 to ``Words``
     - words per row, for fast-row and fast-column addressing
   * - ``Number``
     - 0 to 7
     - wrapper number, the index of its ports at the block

The address width is ``log2(Words)``. A word address holds the row in its
upper bits and the column in its low ``log2(RowWords)`` bits.

Wrapper ports
~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``clk_i``
     - in
     - 1
     - clock, the block's ``clk_i``
   * - ``rst_ni``
     - in
     - 1
     - synchronous reset of the wrapper, active low, may differ from the
       block's
   * - ``rd_en_i``
     - in
     - 1
     - user read
   * - ``rd_addr_i``
     - in
     - ``log2(Words)``
     - user read address
   * - ``rd_data_o``
     - out
     - ``Width``
     - read data, in the cycle after the read
   * - ``rd_error_o``
     - out
     - 1
     - read error flag, with the read data
   * - ``wr_en_i``
     - in
     - 1
     - user write
   * - ``wr_addr_i``
     - in
     - ``log2(Words)``
     - user write address
   * - ``wr_data_i``
     - in
     - ``Width``
     - user write data
   * - ``test_req_o``
     - out
     - 1
     - test request to the user
   * - ``test_ack_i``
     - in
     - 1
     - the user has stopped using the buffer
   * - ``owned_o``
     - out
     - 1
     - the array is on the test port
   * - ``lost_o``
     - out
     - 1
     - contents-lost status
   * - ``lost_clear_i``
     - in
     - 1
     - clears ``lost_o``, one-cycle pulse
   * - ``mtb_valid_i``
     - in
     - 1
     - test operation valid
   * - ``mtb_id_i``
     - in
     - 3
     - wrapper number of the operation
   * - ``mtb_op_i``
     - in
     - 2
     - 0 read, 1 write, 2 descriptor read, 3 release
   * - ``mtb_addr_i``
     - in
     - 12
     - word address of a read or write
   * - ``mtb_wdata_i``
     - in
     - 65
     - write data, data bits in ``[Width-1:0]``, check bit in ``[Width]``
   * - ``mtb_keep_i``
     - in
     - 1
     - with a release, the contents are as before the grant
   * - ``mtb_own_i``
     - in
     - 1
     - the block's request, ``mtb_own_o[Number]``
   * - ``mtb_ack_o``
     - out
     - 1
     - the wrapper is owned, to ``mtb_ack_i[Number]``
   * - ``mtb_rvalid_o``
     - out
     - 1
     - answer to a read or descriptor read, to ``mtb_rvalid_i[Number]``
   * - ``mtb_rdata_o``
     - out
     - 65
     - answer, to ``mtb_rdata_i[Number]``; zero while ``mtb_rvalid_o`` is low
   * - ``mtb_err_o``
     - out
     - 2
     - [0] user access while owned, [1] functional read check failed; each a
       one-cycle pulse per event, to ``mtb_err_i[Number]``

The wrapper registers every ``mtb_*`` input before use, and every ``mtb_*``
output, ``test_req_o``, ``owned_o`` and ``lost_o`` is a flop output.
``rd_data_o`` and ``rd_error_o`` come from the array's read port through the
check logic.

Functional reads and writes
~~~~~~~~~~~~~~~~~~~~~~~~~~~

A user write in cycle t stores ``wr_data_i`` and a check bit, the parity of
the data bits XOR the parity of the address bits, and is seen by a read
issued in cycle t+1 or later. A user read in cycle t returns ``rd_data_o`` and
``rd_error_o`` in cycle t+1, from the array through one multiplexer level and
with no added cycle. Both outputs are undefined in a cycle that follows no
read. ``rd_error_o`` is high when the stored check bit differs from the parity
of the stored data XOR the parity of the read address, and the wrapper then
also pulses ``mtb_err_o[1]`` for one cycle, no later than two cycles after the
read. A user that wants correction keeps its own code inside ``Width``.

A read and a write of the same word in one cycle return undefined read data,
with ``rd_error_o`` low and no report, because the array does not define the
result. A user read or write in a cycle in which ``owned_o`` is high is not
performed: a read returns zero data with ``rd_error_o`` low, a write is
dropped, and ``mtb_err_o[0]`` pulses once for that cycle. User accesses in
every other cycle are performed, including those between the rise of
``test_req_o`` and the acknowledge. While ``rst_ni`` of the wrapper is low no
access is performed, a read returns zero data with ``rd_error_o`` low, and
nothing is reported. The check of a read in the last cycle before the
wrapper's reset is not reported, although ``rd_error_o`` shows it in the next
cycle. The check of a read two cycles before the reset is reported on
``mtb_err_o[1]`` in the first cycle of the reset.

Ownership
~~~~~~~~~

The block asks for the array with ``mtb_own_o[n]``. The wrapper passes the
request to its user as ``test_req_o``, and the user raises ``test_ack_i``
once it has stopped using the buffer. The wrapper is owned while
``test_req_o`` and ``test_ack_i`` are both high. ``owned_o`` and
``mtb_ack_o`` rise in the cycle after the first cycle in which both are high,
and from that cycle on the array is on the test port. The user must hold
``test_ack_i`` high until ``test_req_o`` falls and drop it afterwards.

.. list-table::
   :header-rows: 1

   * - ``test_req_o``
     - ``test_ack_i``
     - ``owned_o`` in the next cycle
     - array
   * - low
     - low
     - low
     - user
   * - high
     - low
     - low
     - user (request pending)
   * - high
     - high
     - high
     - test port
   * - low
     - high
     - low
     - user (the user must drop the acknowledge)

``test_req_o`` rises only when the wrapper has seen ``mtb_own_i`` low since
its last grant ended, or since its reset ended, and has seen ``test_ack_i``
low since ``test_req_o`` last fell. The grant ends in the cycle in which the
release takes effect, the wrapper sees ``mtb_own_i`` low, or ``test_ack_i`` is
low.
``test_req_o``, ``owned_o`` and ``mtb_ack_o`` fall in the next cycle, and from
that cycle on the array is back on the user's ports, so a user access in it is
performed. A user access in the cycle in which the user drops its
acknowledge is still made while owned, so it is not performed.

Contents-lost status
~~~~~~~~~~~~~~~~~~~~

``lost_o`` tells the user that the array no longer holds what it wrote. It
is set:

* by the wrapper's reset, and while ``rst_ni`` is low;
* by a release without keep;
* when the array leaves the test port after a test write other than by a
  release with keep, that is when ``mtb_own_i`` falls, the user drops
  ``test_ack_i`` or the wrapper is reset while owned after a test write of
  that grant.

It rises in the same cycle in which ``owned_o`` falls, so a user read in the
first cycle back already sees it. It stays high until the user pulses
``lost_clear_i``. A clear in the cycle in which a cause sets it leaves it
set. A read of a word that has not been written since ``lost_o`` rose may
return any value and raise ``rd_error_o``, except after a march test, which
leaves every word reading zero without error.

Test operations at the wrapper
~~~~~~~~~~~~~~~~~~~~~~~~~~~~~~

An operation sampled at the wrapper's inputs in cycle t is performed in
cycle t+1, provided ``mtb_valid_i`` is high, ``mtb_id_i`` equals ``Number``
and ``owned_o`` is high in cycle t+1. Any other operation is ignored. Address
bits at and above ``log2(Words)`` are ignored.

.. list-table::
   :header-rows: 1

   * - operation
     - effect
   * - read (0)
     - reads the raw word, ``Width`` data bits and the check bit, into
       ``mtb_rdata_o[Width:0]`` with ``mtb_rvalid_o`` in cycle t+3; the bits
       above are zero
   * - write (1)
     - writes ``mtb_wdata_i[Width:0]`` exactly as sent, check bit included;
       the bits above are ignored
   * - descriptor read (2)
     - answers in cycle t+3, in order with the reads, with the descriptor
       word below
   * - release (3)
     - after every earlier operation, connects the array back to the user,
       drops ``test_req_o``, ``owned_o`` and ``mtb_ack_o`` from cycle t+2,
       and sets ``lost_o`` from cycle t+2 unless ``mtb_keep_i`` is high;
       later operations are ignored until the next grant

Descriptor word, all other bits zero:

.. list-table::
   :header-rows: 1

   * - bits
     - field
   * - 3:0
     - ``log2(Words)``, 6 to 12
   * - 10:4
     - ``Width``, 8 to 64
   * - 14:11
     - ``log2(RowWords)``, 0 to 12
   * - 17:15
     - ``Number``
   * - 18
     - 1, so that an all-zero bus never matches

Memory test bus at the block
~~~~~~~~~~~~~~~~~~~~~~~~~~~~

Block parameters (wrapper n uses field n of each vector, and wrappers at and
above ``NumWrappers`` are absent):

.. list-table::
   :header-rows: 1

   * - parameter
     - default
     - meaning
   * - ``NumWrappers``
     - 4
     - wrappers connected, 0 to 8
   * - ``WrapWordsLog2``
     - ``{4'd6, 4'd6, 4'd6, 4'd6, 4'd6, 4'd12, 4'd8, 4'd10}``
     - 8 x 4 bits, ``log2(Words)`` of wrapper n in bits ``4n+3:4n``
   * - ``WrapWidth``
     - 64, 32, 16, 48 for wrappers 0 to 3, 8 above
     - 8 x 7 bits, ``Width`` of wrapper n in bits ``7n+6:7n``
   * - ``WrapRowLog2``
     - 5, 4, 6, 3 for wrappers 0 to 3, 3 above
     - 8 x 4 bits, ``log2(RowWords)`` of wrapper n in bits ``4n+3:4n``

The defaults describe the four buffers of the testbench: 1,024 x 64,
256 x 32, 4,096 x 16 and 64 x 48.

Ports of ``pcs_mbist``, where W is ``NumWrappers``, or 1 when
``NumWrappers`` is 0 (the outputs are then held low and the inputs ignored):

.. list-table::
   :header-rows: 1

   * - port
     - dir
     - width
     - meaning
   * - ``mtb_valid_o``
     - out
     - 1
     - test operation valid, shared by every wrapper
   * - ``mtb_id_o``
     - out
     - 3
     - wrapper number
   * - ``mtb_op_o``
     - out
     - 2
     - 0 read, 1 write, 2 descriptor read, 3 release
   * - ``mtb_addr_o``
     - out
     - 12
     - word address
   * - ``mtb_wdata_o``
     - out
     - 65
     - write data, data bits and check bit, zero above the wrapper's width
   * - ``mtb_keep_o``
     - out
     - 1
     - keep bit of a release, zero with other operations
   * - ``mtb_own_o``
     - out
     - W
     - request, bit n for wrapper n
   * - ``mtb_ack_i``
     - in
     - W
     - acknowledge of wrapper n
   * - ``mtb_rvalid_i``
     - in
     - W
     - answer valid of wrapper n
   * - ``mtb_rdata_i``
     - in
     - W x 65
     - answer of wrapper n in bits ``65n+64:65n``
   * - ``mtb_err_i``
     - in
     - W x 2
     - error pulses of wrapper n in bits ``2n+1:2n``

The block sends at most one operation per cycle. While ``mtb_valid_o`` is low
the other request outputs are zero. At most one bit of ``mtb_own_o`` is high
at a time.

Bus timing
~~~~~~~~~~

Both ends register what they send and what they receive. Between them the
integrator may place 0 to 4 pipeline stages (flops on ``clk_i``, with or
without reset) on each signal group, and the groups need not have equal
counts:

.. list-table::
   :header-rows: 1

   * - group
     - signals
   * - request
     - ``mtb_valid``, ``mtb_id``, ``mtb_op``, ``mtb_addr``, ``mtb_wdata``,
       ``mtb_keep``, all with the same count
   * - ownership of wrapper n
     - ``mtb_own[n]``
   * - acknowledge of wrapper n
     - ``mtb_ack[n]``
   * - answer of wrapper n
     - ``mtb_rvalid[n]`` and ``mtb_rdata[n]``, with the same count
   * - error of wrapper n
     - ``mtb_err[n]``

A read issued at ``mtb_valid_o`` in cycle t is answered at ``mtb_rvalid_i``
in cycle t + 3 + (request stages) + (answer stages), at most t+11. Answers
come in the order of the reads. The engines issue one operation per cycle
without waiting on a read for any fixed round trip up to 16 cycles, counted
inside the block, which covers the block's own output and input registers.
No rule of the protocol depends on the stage counts: the descriptor and the
release travel in band with the operations, and stale acknowledges and
answers are discarded in the drain window.

.. list-table::
   :header-rows: 1

   * - figure
     - value
   * - pipeline stages per signal group
     - 0 to 4
   * - read round trip inside the block, engine to engine
     - at most 16 cycles
   * - drain window after every fall of ``mtb_own_o[n]`` and after reset
     - 32 cycles
   * - response limit, read or descriptor issue to its answer
     - 32 cycles
   * - acknowledge fall limit, release issue to the fall seen
     - 32 cycles
   * - grant timeout, rise of ``mtb_own_o[n]`` to the acknowledge seen
     - ``WRAP_GRANT_TIMEOUT`` cycles, 1,024 after reset
   * - alarm latency, cause to ``fault_o``
     - at most 16 cycles

Grants
~~~~~~

The controller serves the wrappers whose mode in force is not off, in turn by
wrapper number from the one after the last served, and owns at most one at a
time. A wrapper is passed over while it is in its drain window or while its
acknowledge is high. At the start of each request the controller latches the
wrapper's mode, skip-pause bit and deadline and the global grant timeout;
``WRAP_ACTIVE`` shows the latched values.

1. The block raises ``mtb_own_o[n]``.
2. When it sees ``mtb_ack_i[n]`` high, the wrapper is granted. If the
   acknowledge is not seen within the grant timeout, the block withdraws the
   request: ``mtb_own_o[n]`` falls, ``WRAP_ERRORS.grant_timeouts``
   increments, and nothing is logged. An acknowledge that arrives within
   the timeout always grants, one that arrives more than two cycles after
   it never does, and one in between may do either.
3. The first operation of a grant is a descriptor read. The answer must equal
   the descriptor of the block's parameters for wrapper n, all 65 bits.
4. The engine runs the test of the mode (see Wrapper tests).
5. The last operation is a release, with ``mtb_keep_o`` high only when the
   contents are as before the grant.
6. When the block sees ``mtb_ack_i[n]`` fall after its release, it drops
   ``mtb_own_o[n]``, so the release is never overtaken by the fall of the
   request.

After every fall of ``mtb_own_o[n]``, and for every wrapper after reset of the
block, wrapper n is in a 32-cycle drain window. Its acknowledge and its
answers are discarded without error in the window, because they may still be
in the pipeline stages. A new request to n waits for the end of the window and
for its acknowledge to be low, without a time limit. Reports on
``mtb_err_i[n]`` are never discarded, since each is a real event. An
acknowledge that rises while the block does not request it is ignored and
is not an error. Answers that arrive between the release and the end of the
drain window are discarded without error, so reads still in flight at a
release cost nothing.

Protocol errors
~~~~~~~~~~~~~~~

Each protocol error is logged in class 14 (``wrap_protocol``) with memory
``0x30 + n``, address 0 and the reason in the syndrome field, increments
``WRAP_ERRORS.protocol_errors``, is shown in ``WRAP_STATUS.last_error`` and
sets alarm bit 9 within 16 cycles of its detection. If the wrapper is granted
and its release has not been sent, the test ends at once with a release
without keep, the engine stops without a verdict, and the test or segment
counts as neither done nor failed, so a transparent segment is taken again
at the next grant. The block reports at most one of reasons 1 to 5 per grant,
the first it detects; every ``mtb_err_i`` report is logged.

.. list-table::
   :header-rows: 1

   * - reason
     - name
     - detected when
   * - 1
     - timeout
     - a read or descriptor read issued in cycle t has no answer by cycle
       t+32; detected by cycle t+34
   * - 2
     - stray answer
     - ``mtb_rvalid_i[n]`` high outside the grant, the release and the drain
       window of n, or during the grant with no read of n outstanding
   * - 3
     - descriptor
     - the descriptor answer differs from the block's parameters of n
   * - 4
     - acknowledge early
     - ``mtb_ack_i[n]`` seen low during the grant before the release was
       sent
   * - 5
     - acknowledge late
     - ``mtb_ack_i[n]`` still high at the pin in cycle t+32 for a release
       on ``mtb_valid_o`` in cycle t (a fall at the pin by cycle t+31 is in
       time); ``mtb_own_o[n]`` then falls anyway
   * - 6
     - access while owned
     - a pulse on ``mtb_err_i[n][0]``

A pulse on ``mtb_err_i[n][1]`` is a functional read whose check failed. It is
logged in class 13 (``wrap_read``) with memory ``0x30 + n``, address 0 and
syndrome 0, increments ``WRAP_FAILS.read_errors``, sets alarm bit 9 and has
no effect on a test. Both bits in one cycle give two reports. The counters of
``WRAP_FAILS`` and ``WRAP_ERRORS`` count every event. Reports of one wrapper
and class that meet a report of the same wrapper and class not yet taken by
the logger are merged into it, so ``ERR_COUNT`` of classes 13 and 14 may count
fewer events than the wrapper counters, never more.

Wrapper tests
~~~~~~~~~~~~~

``WRAP_MODE.mode`` selects the test of a wrapper: 0 off, 1 march, 2
transparent, 3 off. ``WRAP_MODE.skip_pause`` skips the pause elements of the
program. Both engines use the programs in force (``MARCH_ELEM``,
``MARCH_CTRL``, ``TTE_ELEM``, ``TTE_CTRL``) with the wrapper's geometry from
the block parameters: the address orders run over the ``log2(Words)`` address
bits, with the column in the low ``log2(RowWords)`` bits and the row above
them, and the backgrounds and patterns cover the ``Width + 1`` stored bits, check
bit included. Test reads and writes are raw.

In march mode one grant covers one whole test of the march program, which
ends with every word cleared to zero data with the check bit equal to the
parity of its address, so that each reads zero without a read error, and a
release without keep. A test that completes increments ``WRAP_DONE.tests``,
and a test that passes also ``WRAP_DONE.sweeps``. A failure increments
``WRAP_FAILS.failed``, sets ``WRAP_STATUS.last_failed`` and sends the fail
log to the logger: one ``march_fail`` report (class 4) per failing word of
the log, up to 16, with memory ``0x30 + n`` and the word as the address,
which sets alarm bit 2. ``WRAP_LAST_FAIL`` holds the last word reported.

In transparent mode one grant covers one 64-word segment, words ``64s`` to
``64s + 63``: the prediction pass with its copy reads, the test, the
signature compare and the restore. The transparent patterns of a wrapper
cover its n = ``Width + 1`` stored bits, with the check bit as bit ``Width``.
Background k is the march background k over the n bits with its check bit
inverted when the background has even weight. The inverse of background k
inverts every stored bit when n is even, and every stored bit except bit
``Width - k`` when n is odd. Every pattern therefore has odd weight, so a
test state fails the check bit at its own address and through a decoder fault
an odd number of address bits away, and a word left in a test state (by an
abort, a reset or a restore that did not take) raises ``rd_error_o`` at the
user's next read of it. Backgrounds 0 and 1 keep different bits, so every
stored bit, the check bit included, is written both ways when both run. With
n odd the inverse state of background 0 holds every stored bit at the inverse
of its content, so a pause element in that state, as in the default program,
tests every cell for retention of the value opposite to the user's, and with
n even the check bit keeps its content there. Words whose copy read failed
its check are left out
of the test and restored as read. A wrapper of 64 words is one segment. The
segments are taken in turn, s from 0 to ``Words / 64 - 1``, and the last one
completes a sweep (``WRAP_DONE.sweeps``). Each copy read is checked against
its check bit. A copy read that fails is reported as ``ref_ue`` (class 3,
memory ``0x30 + n``, the word, alarm bit 1) and the word is restored exactly
as read, so the user's next read of it still raises ``rd_error_o``. A
signature mismatch is reported as ``signature`` (class 7, memory
``0x30 + n``, the segment's first word, alarm bit 5). Either marks the
segment failed (``WRAP_FAILS.failed``, ``WRAP_STATUS.last_failed``) and a
segment that completes increments ``WRAP_DONE.tests``. The release keeps the
contents only when the restore wrote every word, the signatures matched, no
copy read failed its check and no protocol error occurred, because a faulty
cell may not take its restored value. Otherwise ``lost_o`` is set. The user is
stalled for the whole segment, so no reader sees a test state and no write
meets the test.

The next segment number is in ``WRAP_STATUS.segment``. It advances when a
segment completes, pass or fail, and returns to 0 after the last one, at
reset and when the mode in force of the wrapper changes. A change that meets
a grant of the wrapper leaves the number of that grant's segment in place
until the grant ends, and the number is 0 after it. A segment ended by a
protocol error or a withdrawal is taken again.

A wrapper has no repair and is never retired. The default march program takes
about 73,000 cycles on a 1,024-word wrapper with its pauses skipped and about
158,000 with them, and one transparent segment about 2,800 cycles.
Retention faults are found by the check bit at the next read of the word and
by the march with its pauses, not by a transparent segment with its pauses
skipped.

Deadline
~~~~~~~~

``WRAP_DEADLINE`` gives the time allowed for one march test or one sweep, in
units of 1,024 cycles, with 0 for none. The deadline of wrapper n restarts
at reset, whenever its mode in force changes and whenever a test (march) or
sweep (transparent) of n completes, and it runs while the mode in force is
not off, whether or not the wrapper grants. When no completion has happened
for D units of the deadline in force, at least ``1024 * D - 1024`` and at
most ``1024 * D`` cycles after the restart, the wrapper is overdue: a
``wrap_overdue`` report (class 15, memory ``0x30 + n``, address and syndrome
0) is logged once, ``WRAP_STATUS.overdue`` is set, and alarm bit 10 is set
within 16 cycles. The overdue bit clears at the next restart, and a wrapper
that stays overdue is not reported again. A user that never grants is found
this way, since a grant timeout alone is only counted.

Reset of either side
~~~~~~~~~~~~~~~~~~~~

A reset of the block drops every ``mtb_own_o`` bit and ``mtb_valid_o`` at its
first edge, clears every wrapper register, and starts the drain window of
every wrapper when it ends. A reset of a wrapper alone returns the array to
the user at once, sets ``lost_o`` and drops ``mtb_ack_o``; after it the
wrapper ignores ``mtb_own_i`` until it has seen it low in a cycle after the
reset, so a request that was high before the reset never starts a grant.
Test operations still in flight then reach a wrapper that is not owned and
are ignored.

.. list-table::
   :header-rows: 1

   * - state of wrapper n (``WRAP_STATUS.state``)
     - reset of the block
     - reset of the wrapper
   * - idle (0)
     - drain window, then served as usual
     - ``lost_o`` set, nothing seen by the block
   * - requesting (1)
     - the request falls; a late acknowledge is discarded in the window;
       contents untouched
     - ``test_req_o`` falls; the block withdraws at the grant timeout and
       asks again after the window
   * - granted (2)
     - the array returns to the user when the wrapper sees the request
       fall; ``lost_o`` set after a test write of the grant
     - ``lost_o`` set; the block sees the acknowledge fall early
       (reason 4) and ends the test with a release, which is ignored
   * - releasing (3)
     - the wrapper leaves the test port through the release or the fall of
       the request, whichever reaches it first; ``lost_o`` follows the keep
       bit in the first case and the test-write rule in the second
     - ``lost_o`` set; the block sees the acknowledge fall after its
       release, which is no error
   * - drain (4)
     - the window starts again
     - ``lost_o`` set; the window runs on

An acknowledge dropped by the user during a grant acts like a reset of the
wrapper in state 2, except that ``lost_o`` is set only after a test write of
the grant.

Wrapper registers
~~~~~~~~~~~~~~~~~

``WRAP_MODE``, ``WRAP_DEADLINE`` and ``WRAP_GRANT_TIMEOUT`` are shadow
registers committed with the global values (see Configuration and commit)
and latched by the controller at the start of each request, so a commit
while a wrapper is requested or under test takes effect at its next request.
Each wrapper has a block of eight words at ``0xA00 + 0x20 * n``. Blocks of
wrappers at and above ``NumWrappers`` read as zero and ignore writes without
``pslverr_o``. Counters saturate at their largest value, and all wrapper
status is cleared by reset of the block.

.. list-table::
   :header-rows: 1

   * - offset
     - name
     - type
     - reset
     - fields
   * - 0x9F0
     - ``WRAP_GRANT_TIMEOUT``
     - SH
     - 0x400
     - [15:0] grant timeout in cycles; a write of 0 stores 0x400
   * - 0x9F4
     - ``WRAP_INFO``
     - RO
     - see fields
     - [3:0] wrappers (``NumWrappers``), [8] busy (a request is raised),
       [11:9] owned_id (the wrapper granted, zero when none), [12] owned (a
       wrapper is in state 2 or 3)
   * - 0xA00 + 0x20n
     - ``WRAP_MODE[n]``
     - SH
     - 0
     - [1:0] mode (0 off, 1 march, 2 transparent, 3 off), [2] skip_pause
   * - 0xA04 + 0x20n
     - ``WRAP_DEADLINE[n]``
     - SH
     - 0
     - [15:0] deadline in units of 1,024 cycles, 0 for none
   * - 0xA08 + 0x20n
     - ``WRAP_STATUS[n]``
     - RO
     - 0x4, then 0
     - [2:0] state (0 idle, 1 requesting, 2 granted, 3 releasing, 4 drain),
       [3] overdue, [4] last_failed, [5] last_kept (keep bit of the last
       release), [15:8] segment (next transparent segment), [19:16]
       last_error (reason of the last protocol error, 0 none)
   * - 0xA0C + 0x20n
     - ``WRAP_DONE[n]``
     - RO
     - 0
     - [15:0] tests (march tests and transparent segments completed),
       [31:16] sweeps (transparent sweeps completed plus march tests
       passed)
   * - 0xA10 + 0x20n
     - ``WRAP_FAILS[n]``
     - RO
     - 0
     - [15:0] failed (tests and segments), [31:16] read_errors (functional
       read check errors)
   * - 0xA14 + 0x20n
     - ``WRAP_LAST_FAIL[n]``
     - RO
     - 0
     - [11:0] word (last failing word reported), [31] valid
   * - 0xA18 + 0x20n
     - ``WRAP_ERRORS[n]``
     - RO
     - 0
     - [15:0] grant_timeouts, [31:16] protocol_errors
   * - 0xA1C + 0x20n
     - ``WRAP_ACTIVE[n]``
     - RO
     - 0
     - values latched at the last request: [1:0] mode, [2] skip_pause,
       [31:16] deadline

``WRAP_STATUS.state`` is 4 from the fall of the request, or from reset,
until the window has ended and the acknowledge is low, so every present
wrapper reads 0x4 after reset and 0 once its window has passed with its
acknowledge low.

Outcomes that meet
~~~~~~~~~~~~~~~~~~

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - withdrawal at the grant timeout and the acknowledge in the same cycle
     - the withdrawal wins, the acknowledge is discarded in the drain window
       and the grant timeout is counted; the wrapper drops ownership when it
       sees the request fall, without a test write, so ``lost_o`` is not set
   * - user access in the cycle in which ``owned_o`` rises
     - not performed, reported on ``mtb_err_o[0]``
   * - user access in the cycle before ``owned_o`` rises, including the first
       cycle of the acknowledge
     - performed
   * - user access in the cycle in which the user drops its acknowledge
     - not performed, reported on ``mtb_err_o[0]``
   * - user access in the cycle in which ``owned_o`` falls
     - performed, with ``lost_o`` already showing the exit
   * - release with reads in flight
     - every operation sent before the release is performed and answered;
       the answers are discarded by the block without error
   * - test operations after the release, or after the wrapper's reset
     - ignored by the wrapper
   * - block reset or wrapper reset in a handshake state
     - see Reset of either side
   * - acknowledge dropped by the user in mid-segment
     - the array returns to the user at once with ``lost_o`` set after a
       test write; protocol error reason 4; the segment is taken again
   * - commit of ``WRAP_*`` while a wrapper is requested or under test
     - the grant runs with the values latched at its request; the new values
       apply from the next request; a change of the mode in force restarts
       the deadline at once and the segment number at the end of the grant
   * - ``lost_clear_i`` and a cause of ``lost_o`` in one cycle
     - ``lost_o`` stays set
   * - ``mtb_err_i`` report in the drain window or outside any grant
     - logged and counted
   * - user read and write of one word in one cycle
     - read data undefined, no read error, no report
   * - functional read check failure and access-while-owned of one wrapper
       in one cycle
     - two reports, classes 13 and 14

Fault injection
---------------

``FI_BANK_ARM[0]`` arms a write injection: the next write by any engine to
word ``FI_BANK_SEL.word`` of bank ``FI_BANK_SEL.bank`` is stored with the
bits of the mask flipped, and the arm bit clears in the cycle after. The
stored word carries the error wherever it is held, also in a repair CAM
entry. ``FI_BANK_ARM[1]`` arms a read injection: the data of the next read of
that word is delivered with the mask flipped, and the stored word is
unchanged. The ``FI_REF_*`` registers do the same for reference word
``FI_REF_SEL``. An access that starts within two cycles of the APB write
that arms, or that changes the select register while armed, may or may not be
the one that is injected.

Errors, alarms and interrupts
-----------------------------

Every error is a report of one class, with a memory (bank number, 63 for
the reference store, or ``0x30 + n`` for wrapper n), a word address and a
syndrome.

.. list-table::
   :header-rows: 1

   * - class
     - name
     - source
     - alarm bit
   * - 0
     - ``bank_ce``
     - corrected bank word (accumulate or readout)
     -
   * - 1
     - ``bank_ue``
     - uncorrectable bank word
     - 0
   * - 2
     - ``ref_ce``
     - corrected reference word (readout, APB, scrubber)
     -
   * - 3
     - ``ref_ue``
     - uncorrectable reference word
     - 1
   * - 4
     - ``march_fail``
     - failed bank test (memory = bank, address = first failing word)
     - 2
   * - 5
     - ``retire``
     - bank retired (memory = bank, address 0)
     - 3
   * - 6
     - ``no_spare``
     - rotation stopped, no bank ready or in testing, or boot left too few
       passing banks for every channel and a spare (memory and address 0)
     - 4
   * - 7
     - ``signature``
     - transparent test signature mismatch
     - 5
   * - 8
     - ``overrun``
     - dropped slot (memory = late readout bank, address = channel)
     -
   * - 9
     - ``repair``
     - word repaired into the CAM (memory = bank, address = word), or row
       repaired by soft repair at boot (memory = bank, address = 1024 + row)
     -
   * - 10
     - ``scrub_fix``
     - scrubber wrote back a corrected word (memory 63, address, syndrome of
       the corrected error)
     -
   * - 11
     - ``fuse``
     - fuse record refused or fuse load timed out (memory = bank, address =
       fuse word, syndrome = reason: 1 check failed, 2 row already mapped by
       the bank's other record, 3 timeout)
     - 7
   * - 12
     - ``power``
     - power handshake error (memory = bank, address 0, syndrome = reason,
       see Power errors)
     - 8
   * - 13
     - ``wrap_read``
     - functional read check failed in a wrapper (memory ``0x30 + n``,
       address and syndrome 0)
     - 9
   * - 14
     - ``wrap_protocol``
     - wrapper protocol error (memory ``0x30 + n``, address 0, syndrome =
       reason, see Protocol errors)
     - 9
   * - 15
     - ``wrap_overdue``
     - wrapper test or sweep not completed within its deadline (memory
       ``0x30 + n``, address and syndrome 0)
     - 10

Alarm bit 6 is the forced fault (``FAULT_FORCE``). Power errors set alarm
bit 8 from the power controller's pending errors, so the bit is set within 16
cycles even when several banks fail in one cycle. Wrapper read check
failures and protocol errors share alarm bit 9, and overdue wrappers set bit
10. A wrapper march failure, a failed copy read and a wrapper signature
mismatch use classes 4, 3 and 7 with memory ``0x30 + n``, so they set bits 2,
1 and 5 as for the banks and the store. A grant timeout is counted in
``WRAP_ERRORS`` only. Fuse reports are logged
during boot, while ``fault_o`` shows the fault code in any case, so an
enabled fuse alarm keeps ``fault_o`` at the fault code after boot until it is
cleared. A report reaches its counter, the FIFO and the alarm and interrupt
bits within four cycles of leaving its unit, and a W1C, ``FIFO_POP`` or
``COUNT_CLEAR`` write has taken effect when it completes. Every report increments
its class counter, and the counters saturate at 0xFFFFFFFF. Reports in the
same cycle are all counted. A ``COUNT_CLEAR`` in the same cycle as new
reports leaves the counter at the number of that cycle's reports. When a
counter reaches its nonzero threshold from below, the threshold interrupt is
raised.

Reports are also queued in the fail-address FIFO of 32 entries, one per
cycle. Reports from different sources in the same cycle enter in an order
that is free. A report that finds the FIFO full (or its source's holding
stage still full) is lost, ``FIFO_LOST`` increments and the lost interrupt is
raised. The alarm and counters do not depend on the FIFO.

Interrupt bits in ``IRQ_STATUS``:

.. list-table::
   :header-rows: 1

   * - bit
     - cause
   * - 0
     - an alarm bit was set while enabled (enabling a bit that is already set
       does not raise it)
   * - 1
     - overrun
   * - 2
     - a counter reached its threshold
   * - 3
     - a report entered the FIFO
   * - 4
     - a report was lost

Alarm and interrupt bits are sticky. The no-spare alarm is set by its
report, which is logged once when rotation stops, so after a W1C clear it
stays clear while ``STATUS.no_spare`` is still set. A W1C clear in the same cycle as a new
cause leaves the bit set. ``irq_o`` is high while any bit of ``IRQ_STATUS``
and ``IRQ_ENABLE`` are both set, during boot as well, so a cause during boot
can be seen at ``irq_o`` while ``fault_o`` shows the fault code.

``fault_o`` is dual-rail: 2'b01 means no fault and 2'b10 means fault. The
values 2'b00 and 2'b11 are never driven. It shows fault during reset and
initialization and while any bit of ``ALARM_STATUS`` and ``ALARM_ENABLE``
are both set. An alarm reaches ``fault_o`` within 16 cycles of its cause:
the corrupt read leaving the memory, the failing march compare, the
retirement decision, the signature compare, the failing fuse check or fuse
timeout, the power timeout or the change of the synchronized power
acknowledge, a report on ``mtb_err_i`` reaching the block's ports, the
block's detection of a wrapper protocol error, or the deadline of a wrapper
passing.

Collisions
----------

.. list-table::
   :header-rows: 1

   * - requests that meet
     - outcome
   * - events on one word in consecutive cycles
     - each counted in order, as above
   * - boundary and commit
     - the commit is seen if it completed at least one cycle before the slot
       start
   * - boundary and ``CH_BIN_MAP`` write
     - the write is in force for the slot if it completed at least one cycle
       before the slot start, and for the next slot otherwise
   * - boundary and exchange of a bank of that channel
     - no exchange in that cycle, the bank stays armed
   * - boundary in the first cycle that can take an armed readout bank
     - the boundary takes it, and it stays armed
   * - overrun and armed exchange
     - the armed readout bank is not idle until read out and cleared, and it
       stays armed
   * - read of a reference word that waited 32 cycles and writes to it
     - the read is granted first and returns the value from before them
   * - two march engines ending their tests in one cycle
     - both passes count, lower bank number first; failures go to the
       allocator engine 0 first
   * - disable commit while the channel's readout is stalled
     - the ending slot is still sent; its bank is exchanged only when idle
   * - reference read and write on one word
     - the read is held until the write is visible, unless it has waited
       32 cycles
   * - scrub write-back and APB write on one word
     - the APB write wins, the write-back is dropped
   * - several error reports in one cycle
     - all counted; FIFO order among them free
   * - report while the FIFO is full
     - lost and counted
   * - counter at 0xFFFFFFFF
     - stays there
   * - W1C clear and new cause in one cycle
     - the bit stays set
   * - ``COUNT_CLEAR`` and new report in one cycle
     - the counter holds the new reports
   * - APB access while in reset
     - not accepted (``pready_o`` low)
   * - ``REF_CMD`` before the reference clear has finished
     - ``pslverr_o``, no effect
   * - requests on the memory test bus
     - see Outcomes that meet under Memory wrappers
