Pocosin-MBIST architecture
==========================

The block is built from fourteen units around two memory systems, and it
tests a third kind of memory outside it, the peak detector's buffers, through
memory wrappers delivered with it. The
histogram banks are 34 memories of 1,088 x 55 bits (1,024 logical words and
two spare rows of 32 words) behind one bank port router. The reference store is one 16,384 x 55-bit memory behind an arbiter.
One clock and one synchronous reset serve everything. The top,
``pcs_mbist``, has flat ports and connects the units through SystemVerilog
interfaces (``rtl/if``). Assertions sit in checker modules bound to each
unit (``rtl/sva``).

.. code-block:: text

   events ──► pcs_accum[c] ──bank──►┌─────────────────┐
                 ▲   │slot           │                 │
                 │   ▼               │ pcs_bank_router ├──► 34 x pcs_ram_1r1w
            pcs_bank_map ──role────► │  (CAM, inject)  │
              │  ▲  │job             └─────────────────┘
              │  │  ▼                   ▲         ▲
              │  │ pcs_readout ──bank───┘         │
              │  │     │ref     └──► AXI4-Stream  │
              │ test   ▼                          │
              └─► pcs_march[0..1] ──bank──────────┘
                   pcs_ref_store ◄── pcs_regs (APB), pcs_tte, pcs_scrub
   every unit ──err──► pcs_err_log ──► fault_o, irq_o
   fuse macro ◄──► pcs_boot ──test, repair──► pcs_march, pcs_repair
                     └──row map──► pcs_bank_router, assignment ──► pcs_bank_map
   pcs_wrap_test (pcs_march, pcs_tte) ◄──memory test bus──► pcs_mem_wrapper[n]

Units
-----

.. list-table::
   :header-rows: 1

   * - unit
     - module
     - job
   * - register block
     - ``pcs_regs``
     - APB4 registers, shadow copies and commit, fault-injection controls,
       reference-store window
   * - accumulate engine
     - ``pcs_accum`` (one per channel)
     - event acceptance, read, decode, correct, increment, encode, write
   * - bank map
     - ``pcs_bank_map``
     - role table, boundaries, drain, overrun, readout jobs, arming,
       exchange, test queue, test starts and results on both march engines,
       failed tests to the allocator, retirement
   * - bank port router
     - ``pcs_bank_router``
     - connects each bank to the engine its role names, initialization
       clear, write and read injection, CAM substitution
   * - readout engine
     - ``pcs_readout``
     - AXI4-Stream packets with reference bins, clear behind the read
   * - march engine
     - ``pcs_march`` (one per spare, two)
     - microcoded destructive march, each engine on the one bank it holds
   * - transparent test engine
     - ``pcs_tte``
     - content-preserving march of one 64-word reference segment
   * - patrol scrubber
     - ``pcs_scrub``
     - corrects reference words by write-back
   * - reference store
     - ``pcs_ref_store``
     - memory, arbiter, read decoder, initialization clear
   * - repair CAM
     - ``pcs_repair``
     - 16 word-repair entries and their allocation
   * - error logger
     - ``pcs_err_log``
     - counters, fail-address FIFO, alarms, ``fault_o``, ``irq_o``
   * - boot controller
     - ``pcs_boot``
     - boot power phase, fuse load, boot test on both march engines, soft
       repair, role assignment, ``boot_done_o``
   * - bank power controller
     - ``pcs_power``
     - per-bank power handshake, acknowledge synchronizers, timeouts,
       spurious acknowledges, power errors, boot power phase
   * - wrapper test controller
     - ``pcs_wrap_test``
     - memory test bus, wrapper ownership, drain windows, descriptor check,
       protocol errors, deadlines, its own march and transparent test
       engines, wrapper status
   * - memory wrapper (outside the block)
     - ``pcs_mem_wrapper`` (one per buffer)
     - the user's array with a check bit, the user handshake, the
       contents-lost status, the test port

Shared leaf modules are the SECDED encoder, syndrome and correction stages
(``pcs_secded_*``), the RAM wrapper ``pcs_ram_1r1w``, which places arrays
over 4,096 bits in the memory cell ``pcs_sram_cell`` and smaller ones in
flops, and the FIFO ``pcs_fifo``. The package ``pcs_pkg`` holds every width,
type and constant.

Bank port
---------

An engine drives ``pcs_bank_if`` from its own flops with the physical bank
number on every request. There is no backpressure.

* A read issued in cycle t returns ``rd_data`` with ``rd_valid`` in cycle
  t+3 (``BankReadLatency``).
* A write issued in cycle t is visible to a read issued in cycle t+1 or later
  (``BankWriteLatency``).
* A read and a write of the same word issued in the same cycle return
  undefined read data. The memory model returns random data there, so every
  engine must discard such a read.
* A request for a bank that the role table does not give to the engine is
  dropped by the router and flagged by its checker.

The router registers requests next to the bank (cycle t+1 at the memory),
the memory returns data in cycle t+2, and the router registers read data
next to the engine. Bank-side logic in cycle t+1 applies write injection and,
once built, the CAM lookup.

Ownership follows the role table alone:

.. list-table::
   :header-rows: 1

   * - bank state
     - read and write port belong to
   * - accumulate, or readout with ``draining`` set
     - ``pcs_accum`` of the owner channel
   * - readout, not draining, with a job queued or in progress
     - ``pcs_readout``
   * - readout, idle
     - ``pcs_accum`` of the owner channel, because the router's selects are
       registered and the bank can become the accumulate bank at the next
       boundary
   * - testing, under test
     - the ``pcs_march`` engine that holds the bank, never the other one
   * - testing, waiting in the test queue
     - nobody
   * - ready, retired
     - nobody
   * - every bank, during the boot clear
     - the router's clear
   * - a bank under boot test
     - the ``pcs_march`` engine that ``pcs_boot`` gave it to

Boot and row repair
-------------------

``pcs_boot`` holds the march engines and the repair allocator from reset
until the boot test ends, and passes the bank map's test and repair
handshakes through after that, so neither the bank map nor the allocator
knows about boot. It writes the row-repair table through ``pcs_rowmap_if``
and hands the role assignment to the bank map through ``pcs_assign_if`` in
one cycle before ``init_done`` rises. The assignment is always loaded; with
no retirement it equals the bank map's reset state.

The row-repair table sits in the router's bank ports. The row compare and
the redirect to a spare row are made on the selected request before the
request register, so the memory address pins are still driven straight from
a register and the port latencies do not change. The CAM and the injection
compares keep using the registered logical address. The march engines' bank
ports are 11 bits wide: a row field of 32 + s addresses spare row s when
its entry is not in use, and the row that the entry replaces when it is.
Only the boot test uses these addresses, and it steps over the test row of a
spare in use (``skip_rows`` of the test handshake), so a replaced row is never
accessed and a mapped spare row is reached once, through its logical row. A runtime march
reaches a mapped spare row through its logical row.

The march engine counts rows and columns separately, so the address orders
extend to 34 rows without a second address format. Its failing-row set is
one flag per row, set on every failing compare, so a whole failing row is
known even when its words overflow the 16-entry log.

Reference port
--------------

A client drives ``pcs_ref_if``. A read request (``rd_req``, ``rd_addr``) is
held until ``rd_gnt``. The response (``rsp_valid`` with the raw word, the
decoded data, the state and the syndrome) follows exactly five cycles after
the grant (``RefReadLatency``), in grant order. A write request
(``wr_req``, ``wr_addr``, ``wr_word``, ``wr_cond``) is held until
``wr_gnt``. Clients encode their own words with ``pcs_secded_enc`` and the
word address. A write is visible to every read granted after the cycle of its
grant. ``wr_drop`` comes with the grant of a conditional write that was
dropped.

The arbiter grants at most one read and one write per cycle. Readout and APB
reads share the top priority in round-robin, and the scrubber and transparent
test engine use the remaining cycles. A read that has waited 32 cycles is
granted next, ahead of every write to its word, which waits until the read
is granted, so no read waits more than 35 cycles. Until then a read is not
granted while a write to its word is waiting or has been granted less than
the write latency before. Writes are ordered APB, transparent test, scrubber, then the
initialization clear. The store reports ``ref_ce`` and ``ref_ue`` for the reads
it serves to the readout, APB and scrubber clients. The transparent test
engine logs its own reads.

Slot interface
--------------

Each accumulate engine registers its channel's event and slot start in its
input stage (S0). ``pcs_slot_if`` carries, per channel:

* ``boundary`` (engine to map): S0 holds a slot start and initialization is
  done;
* ``in_slot``, ``enable``, ``length``, ``bin_map``, ``bank_valid`` and
  ``bank`` (map to engine): the context of the event in S0 in this cycle. In a boundary cycle
  this is the new slot's context, which the map precomputes in flops, so the
  path is one multiplexer deep;
* ``drained`` (engine to map): a one-cycle pulse, exactly one per boundary,
  ten cycles after it. An event in the cycle before the boundary reads the
  old bank two cycles after the boundary, after its two map stages, and
  writes it nine cycles after the boundary, and that write is visible one
  cycle later, so no read or write tagged with the old bank is pending after
  the pulse.

The map updates the role table at the end of the boundary cycle. The old
accumulate bank becomes a readout bank with ``draining`` set, which keeps
both of its ports, read and write, on the engine until ``drained``.

Accumulate pipeline
-------------------

The engine takes one event per cycle with no stall:

.. list-table::
   :header-rows: 1

   * - stage
     - cycle
     - work
   * - S0
     - t
     - input register, slot context, reject reasons no slot, disabled and
       no bank
   * - S1
     - t+1
     - map stage 1: window offset t - W and its borrow, coarse bin, coarse
       range test, region sizes
   * - S2
     - t+2
     - map stage 2: fine index, window test, bin select, range reject,
       acceptance and every event counter
   * - S3
     - t+3
     - read issue
   * - S4, S5
     - t+4, t+5
     - read in flight
   * - S6
     - t+6
     - read data, syndrome
   * - S7
     - t+7
     - correction, bank and word match against the window, youngest match
   * - S8
     - t+8
     - forwarding select and saturating increment
   * - S9
     - t+9
     - encode, clean or poisoned, error report
   * - S10
     - t+10
     - write issue, visible to reads from t+11

The forwarding window is the seven older operations: the increment
register, the encode register and a history of the last five issued writes
with their bank, word, data and state, youngest match first. A bank returns
to accumulation only after its 1,024-word clear, long after the history has
emptied of its writes. A read in cycle w and a
write in cycle w to the same word always belong to operations seven apart,
so the writer is inside the window and the garbage read is replaced. Every
operation carries its bank, word, lane and word state. The increment stage
takes its source word from the youngest older operation in flight to the
same bank and word whose write is not yet visible to this operation's read,
and from the corrected memory word otherwise. A forwarded source carries its
own word state, and the status of the replaced read is ignored. The
increment with its forwarding select is the only single-cycle loop.

Jobs and readout
----------------

The map pushes a readout job (channel, bank, length, bin map, slot sequence) on
``pcs_job_if`` when a readout bank has drained, in boundary order and in
increasing channel order within one cycle. Pushing at drain time keeps the
boundary order only because every engine drains exactly ten cycles after
its boundary. Slot starts of one channel are at least 64 cycles apart, so a
channel never has two banks draining at once. The readout engine reads the
words of the job's length, requests the matching reference words, sends one
beat per word, writes the cleared word behind every word read and the words
beyond the length, and pulses ``done`` with the bank once the last beat has
been accepted and the last clearing write is visible. The next job starts
after ``done``. Two FIFOs of eight entries, for histogram and reference
words, are fed by credits that return eight cycles after a read is issued,
which sustains one beat per cycle. The arbiter numbers its clients readout
0, APB 1, scrubber 2 and transparent test 3.

Bin maps
--------

The bin map is a per-channel register in ``pcs_regs``. A copy one cycle
behind it is ``cfg.next_map``, so a write that completes in cycle t reaches
a slot start in cycle t + 1 (registered once by the engine's S0) and no
earlier one. The bank map latches ``next_map`` at the boundary as the map in
force, hands the new map to S0 in the boundary cycle as it does the length,
keeps the sealed slot's map in the readout job entry, and shows the map in
force on the role view for ``CH_ACTIVE_MAP``. The commit logic never sees
the map register.

The engine's map stages (``pcs_accum_map``) take the time, map and length of
the event in S0. The first forms t - W with its borrow, the coarse bin
``t[14:3] >> k``, its range test against L, and the region sizes
B = 4,096 >> k and F. The second shifts the offset by f, tests it against F,
and selects B plus the fine index or the coarse bin. With a fine region the
coarse region has at most 2,048 bins, so B fits the 12-bit bin. A fine-region
bin is below L by construction, so the range result is a select, not a
compare, in the second stage. Acceptance conditions 1 to 3 are judged in S0
from the slot context and carried through both stages.

The readout keeps the job's map (with W's low f bits cleared) for the packet
and sends it in ``tuser`` on every beat. A plan stage (``pcs_readout_plan``)
works one word ahead of the reference request register. It keeps the start
times of the four fine bins of the next fine word, set from the window at the
first fine word and advanced by ``4 << f`` per word, so no multiply is
needed. From them it gives the number of reads (0, 1 or 2), the two reference
addresses and, per bin, the lane and whether the bin starts inside the range.
Word 0 is always coarse, because the coarse region is at least 128 words
whenever there is a fine region, so the first request leaves in the same
cycle as without a map. An eight-entry plan FIFO keeps the planned words in
request order. On the response side one reference entry per word is built
from its responses (the first of two is held), with the highest word state,
and pushed into the reference beat buffer, so the beat assembly and the
per-word credits stay as they were. A second read of a word holds the
reference port one more cycle.

Test handshake
--------------

Each march engine has its own ``pcs_test_if``, its own bank port into the
router and its own error report port. The bank map (``pcs_bank_map_tests``)
keeps the banks in testing in one queue, in the order in which they entered
testing, with the two spares of reset first in increasing bank number. An
engine is free when it holds no bank and is not busy. In every cycle the free
engines take the queue head in engine order, so engine 0 takes the head when
both are free and engine 1 the next bank. The map pulses ``start`` with
``bank`` one cycle later, and from that cycle the bank is under test on that
engine (``under_test`` and ``test_engine`` in ``pcs_role_if``,
``BANK_STATE[13]`` and ``[14]``) until it passes or is retired. The router
connects a bank under test to its own engine alone and checks this on the
live table, so a request of the other engine is dropped.

The engine latches the program in force, runs it, clears a passing bank and
pulses ``done`` with ``pass``, the fail count, the overflow flag and up to 16
distinct failing words in the order of their first failure, after its last
write is visible. Its fail log stays in place until its next test starts.
``busy`` stays high through the ``done`` cycle, so the map never starts a test
in that cycle. A passing bank becomes ready in the next cycle. When both
engines pass in one cycle, ``tests_done`` advances by two and the lower bank
number gets the lower ``test_seq``.

A failed test joins a failure queue of engine numbers, engine 0 first when
both fail in one cycle. The engine keeps its bank and starts nothing else.
While the allocator is idle, the map hands it the queue head on
``pcs_repair_if`` as a one-cycle ``take`` with the engine, the bank and
whether the test was a retest. The allocator reads the fail log of that
engine and answers with one ``verdict``. A retirement when the test was a
retest, the log overflowed or the failing words do not fit the free entries,
and otherwise one entry per cycle and then a retest, which the map starts on
the same engine once it is no longer busy. The next failed test is handed
over in the cycle after the verdict. A retired bank's entries are freed in the
cycle of the decision, and its engine is free from the next cycle.

The default program with its clear takes 157,716 cycles from the exchange
that puts a bank into testing to its ``done``, when an engine is free: two
retention pauses of 42,500 cycles, 71,680 operations, 1,024 clear writes, and
the rest for the queue, start, drain and hand-over.

Arming and exchange
-------------------

The banks in service are the accumulate and readout banks of all channels.
While rotation is on and a bank is ready, the map arms one of them. A
tournament over the 34 banks (``pcs_bank_map_search``) ranks them suspect
first, then by the age ``tests_done - test_seq`` modulo 65,536, then by the
lower bank number. Its key register and three registered levels make the
result exactly four cycles old, with roles and ages from the same cycle. The
map arms the result only if the bank is in service in the current table and
was not exchanged in during the last four cycles, which a four-stage shift
register of exchange bits records. A stale result therefore never pulls a
bank that has just come into service straight back into testing.

The armed bank stays armed across its channel's boundaries, so an oldest bank
that is the accumulate bank waits for its channel's next boundary instead of
being passed over. The exchange is decided on the registered table in the
cycle itself: the armed bank must be exchangeable (a readout bank, or either
bank of a disabled channel), idle (not draining, read out and cleared, no job
waiting or running) and its channel must have no boundary in that cycle. An
armed readout bank that finishes its clear in its channel's boundary cycle
becomes the accumulate bank in that boundary, so it is not exchanged then and
is not exchangeable afterwards until it is a readout bank again. The spare
chosen for the arming (see Power gating) takes its role and owner, the channel's pointers are renamed to
it, and the armed bank joins the test queue. Turning rotation off drops the
arming and holds new test starts, and a test in flight runs to its end.

Power gating
------------

Each bank's power request, mode and synchronized acknowledge belong to
``pcs_power``. The request changes only in a cycle in which the synchronized
acknowledge equals it, and never after a power error. One 16-bit counter per
bank first times the 1,024-cycle window of the boot power phase and then
counts each handshake's timeout down from its request edge. A spurious
acknowledge is a change of the synchronized acknowledge while it equalled the
request. Errors wait as pending bits with their reasons and leave on the
controller's own report port, lowest bank first, two cycles after detection.
The controller's ``alarm_o`` is high from the cycle after a detection until
the last pending report has left, and the logger sets alarm bit 8 from it, so
the alarm does not wait behind the 34 reports of a worst cycle. The
controller gives every unit the registered state of each bank, with ``on``
falling in the cycle in which the request rises.

The bank map decides what each bank should be. ``pcs_bank_map_power`` holds
the slot measure of the lowest enabled channel, the pace in force and its
timer with a registered expiry flag, the arming, the spare choice, the power
wants, the wake scheduling and the suspect flags of banks that lost power in
service. The choice compares the ages of the ready spares from a table up to
four cycles old and is checked against the current roles, as the arming
search is. A ready spare is asked to retain after a four-cycle settle
counter, so the router's last write to it has landed before the request
rises. A spare whose request rose since its last test enters the test queue
of ``pcs_bank_map_tests`` with a wake flag once it is on again, and its
engine runs the wake check instead of the program. Banks with a power error
are retired by the test unit at the end of a held test, at a queue start or
at a retest, with the verdict ignored, and their CAM entries are freed as for
any retirement. Retirements of several banks in one cycle wait as pending
bits in ``pcs_bank_map_report`` and are reported one per cycle.

The router applies the access rule twice: at the request select, which also
covers the boot connections and the clear, and again at the stage next to
the bank, where a request whose bank lost power in between is dropped before
it reaches the memory or a repair entry. A bank in service is never blocked.
The boot controller holds the initialization clear until the power phase
ends and leaves out the banks that did not come up. The readout engine ORs
the suspect flag of its bank into the packet's invalid-point flag from the
cycle after the job is taken until the last beat is first presented.

Memory test bus
---------------

The wrapper test controller ``pcs_wrap_test`` owns its own instances of
``pcs_march`` and ``pcs_tte``, built with the wrapper port, a 12-bit address
and 65 data bits. The bank and reference-store instances keep their ports and
behaviour, and the wrapper instances take the geometry of the wrapper under
test at run time: address bits, data mask of ``Width + 1`` bits, row bits and
the skip-pause bit. Separate instances keep the bank rotation and the
reference sweep on their own budgets. The controller turns the engines' test
ports into bus operations, one per cycle, and turns answers back into read
data in order. For the transparent engine it sets the word state of each
answer from the check bit of the word at the address of its read, clean or
uncorrectable, so a copy read that fails its check counts as a detection as
a decode error does on the reference store.

The controller serves one wrapper at a time. Its grant sequence is the
request, the descriptor read and its compare, the engine's run, the release
with its keep bit and the wait for the acknowledge to fall. Each wrapper has
its own drain timer, deadline timer and status counters, so drains and
deadlines run while another wrapper is served. Outstanding reads of the
wrapper under test sit in an in-order queue with their issue times, which
gives the response limit and the stray-answer check. Every protocol error,
read check report and overdue deadline waits as a pending bit and leaves on
the controller's own report port, one per cycle, and the engines have a
report port each.

Every ``mtb_*`` output of the block is a flop, and every input is registered
before use. The wrapper registers its inputs, performs an operation in the
next cycle and registers its answer one cycle after the array read, so its
latency is three cycles. With four stages each way, a read issued by an
engine comes back in at most 13 cycles: the output flop, four stages, the
wrapper's three cycles, four stages and the input flop. The engines accept
any fixed round trip up to 16 cycles, and the response limit of 32 cycles and
the drain window of 32 cycles both cover the longest round trip with room.
The wrapper's functional ports reach the array through one multiplexer, whose
select is the registered owned state, so a user read takes the array's own
single cycle.

Repair CAM
----------

The allocator holds the valid bit, bank and word of the 16 entries and
publishes them on ``pcs_cam_if``. The entry data lives in the router next to
the banks. In the bank-side stage the router matches every request against
the entries, suppresses the memory access on a hit and reads or writes the
entry's data instead, so the latencies stay at three and one cycles. Write
injection is applied before this split, and read injection after it.

Segment buffer
--------------

The reference store holds the transparent test's 64-word buffer with a valid
bit per word (``pcs_ref_segment``). While a segment is locked, a read of the
test engine with ``copy`` set fills the buffer word unless it is already
valid, reads of other clients take a valid buffer word at the memory-access
stage, and an APB write to a locked word writes the buffer. A second bit per
word marks the words to write back: those whose copy read was clean or
corrected, and those APB wrote. The write-back runs in word order on
the test engine's write slot, so APB writes keep their priority, takes one
cycle for each word that it passes over, and a word it has passed is written
directly. A scrub write-back to a locked segment is dropped.

The test engine keeps its own copy of the segment, each word re-encoded from
its corrected data, with a skip bit per word that is set when the copy read
was not clean. Both passes walk the same pointer (background, element,
word and operation) over every background of the latched mask. The current
element and the background's two test patterns are registered when the
pointer moves, so an operation's address and data come from registers and the
64-word copy. The prediction pass issues nothing and takes one cycle per operation,
one per pause element and one per element that is skipped because it runs
in the first background only. The test pass counts a pause element's length
in cycles with no request. A word with its skip bit set is passed over in one
cycle per element in either pass, so it is neither written nor read. The
write-back writes it corrected, or leaves it alone if its copy read was
uncorrectable and APB did not write it. Reads are compressed into a 55-bit MISR (x^55 + x^24 + 1). With the
default program a segment is locked for 45,297 cycles (copy, a 1,283-cycle
prediction pass, a 43,882-cycle test pass with its 42,500-cycle pause, and
the write-back), measured by the unit testbench with client traffic.

Errors
------

Every unit reports through its own ``pcs_err_if`` source, one report per
cycle at most. The logger has one port per source: one per accumulate
engine, then readout, reference store, bank map, transparent test, scrubber,
repair CAM and one per march engine. Each march engine reports
``march_fail`` once per test, at its first failing compare, so that the
alarm meets its 16-cycle bound. A retirement is reported by the bank map in the cycle after
the allocator's verdict, ahead of ``no_spare`` and overruns on that port.
The allocator's ``repair`` reports, one per entry written, go through the
repair CAM's own port, so a retirement never waits behind them.

Budgets
-------

.. list-table::
   :header-rows: 1

   * - item
     - figure
   * - clock
     - 425 MHz, 2.353 ns
   * - cycles per slot at 200 us
     - 85,000
   * - default program on one bank with clear
     - 2 x 42,500 + 71,680 + 1,024 cycles, 157,716 from exchange to done
   * - tests in flight
     - two, one per march engine, so one exchange per about 79,000 cycles
   * - rotation period
     - every bank tested within 40 slots of 200 us or more
   * - reference read wait
     - at most 64 cycles per read
   * - alarm latency
     - at most 16 cycles to ``fault_o``
   * - accumulate throughput
     - one event per cycle per channel

Rotation period
---------------

``make rotation-period`` runs the bank map, both march engines, the router
with its 34 banks and the allocator at the full size with the default
program, 16 enabled channels whose slot starts are spread evenly over the
slot, and a testbench readout that reads and clears every readout bank. It
stops once every bank has completed two tests and reports the longest
interval between two completed tests of one bank, and the longest interval
still open at the end. The one-spare runs give bank 33, a spare at reset, 17
stuck words, one more than the fail log holds, so its first test fails and
it is retired. One spare is then left, and the intervals are counted from
the retirement over the 33 remaining banks. A short run of the same bench, up
to the first two tests and two exchanges, is in the test list.

.. list-table::
   :header-rows: 1

   * - spares
     - slot
     - cycles run
     - longest interval
     - target
   * - two
     - 85,000 cycles (200 us)
     - 5,838,283
     - 34.81 slots
     - 40 slots, met
   * - two
     - 170,000 cycles (400 us)
     - 6,280,881
     - 18.74 slots
     - 40 slots, met
   * - one
     - 85,000 cycles (200 us)
     - 11,351,005
     - 67.06 slots
     - 40 slots, missed
   * - one
     - 170,000 cycles (400 us)
     - 11,357,978
     - 33.87 slots
     - 40 slots, met
   * - two, gated, pace register 65,535
     - 85,000 cycles (200 us)
     - 6,008,283
     - 36.81 slots
     - 40 slots, met
   * - two, gated, pace register 65,535
     - 425,000 cycles (1 ms)
     - 29,060,881
     - 36.00 slots
     - 40 slots, met

The bench runs the real bank power controller with an acknowledge model
that answers after 4 to 200 cycles, and waits for the boot power phase, so
every run is 1,024 cycles longer than before power gating. The 400 us figure
with two spares moved from 19.26 to 18.74 slots with the change of the spare
choice to the spare tested first. With spares gated the pace in force is one
slot at both lengths, because the slot measure holds the register's largest
value to it. At 200 us the pace then sets the rotation, one arming per 85,000
cycles against the 79,000 that two engines allow, so the period grows from
34.81 to 36.81 slots, and the spares are off or retained for only 3.8% of
their spare time, because a test is longer than the pace. At 1 ms the spares
are off or retained for 77.2% of their spare time (81.3% for most banks,
54.3% at least). The longest interval there is bank 33's first, because the
first arming after boot waits until channel 0 has had a measured slot; later
intervals are 33.0 to 35.0 slots. With the pace equal to the slot the
armings lock to one phase of channel 0's slot, so an arming that finds the
oldest bank just become an accumulate bank waits a whole slot for its
exchange, with the chosen spare on.

Both spares start their tests at reset, pass in the same cycle and are
exchanged within a few cycles of each other, and later pairs of tests tend to
stay together. Exchanges therefore come in pairs about every 157,718 cycles,
which at 85,000-cycle slots is 1.86 slots, close to the two-slot period in
which a channel's banks swap roles. An arming rule that took only readout
banks passed over an oldest bank that was the accumulate bank at several
pairs in a row and measured 44.53 slots. Arming the oldest bank in service and
holding the arming until the bank is an idle readout bank removes that skip.
The measured 34.81 slots are close to the 31.6 slots that 34 banks take
through the two engines at one pair of tests per 1.86 slots.

With one spare, tests run one at a time on one engine. The 33 banks then take
at least 33 x 157,716 cycles, 61.2 slots of 200 us, whatever the exchange rule,
and each exchange adds its wait for the armed bank to become an idle readout
bank. The two runs measured 5.70 and 5.76 million cycles (172,700 and
174,500 cycles per test), so the period stays near 13.5 ms whatever the slot
length, and 40 slots hold only for slots of about 340 us or more, an estimate
from these two runs. Nearly all of the period is the test itself, so only a
shorter program would bring it within 40 slots of 200 us, and shorter
retention pauses would miss retention faults.

Timing
------

``make synth`` synthesizes the full size for the ASAP7 slow corner at
2.353 ns and times it twice: with the synthesis tool's estimate of the layout
(wires, clock tree and buffers at the ports), and with ideal clocks before any
buffering or sizing, where every high-fanout net is still driven by one cell.
Synthesis aims at 95% of the period, because the timing with ideal clocks
sees the unbuffered fanout that the estimate counts as buffered. ``make
synth`` fails when the full size misses the clock by the estimate or keeps
less than 100 ps of setup slack with ideal clocks.
``make synth-pcs_mbist.4`` builds the layout size (4 channels), which fails
only on the estimate but reports both. Hold is timed at the fast corner with
ideal clocks. The last runs gave:

.. list-table::
   :header-rows: 1

   * - figure
     - full size (16 channels)
     - layout size (4 channels)
   * - cells
     - 370,348
     - 165,715
   * - registers
     - 65,674
     - 36,141
   * - macros
     - 836
     - 236
   * - worst setup slack, ideal clocks, slow corner
     - +155.2 ps, from the wrapper test controller's current wrapper to its
       response tracker
     - +188.2 ps
   * - worst setup slack, layout estimate, slow corner
     - +155 ps
     - +206 ps
   * - worst hold slack, ideal clocks, fast corner
     - +1.7 ps, before any hold repair
     - +1.7 ps

Synthesis trades spare time for area, so the thinnest paths are long but not
deep in logic, and small edits of the text move single paths by 200 ps and
more. The requirement is therefore at least 100 ps with ideal clocks, a
margin that such moves do not use up. The worst endpoint with ideal clocks
is the wrapper test controller's response tracker, from its current wrapper
(+155.2 ps).

Longer paths were shortened as follows:

* The next-slot bank of each channel comes from registered idle flags of the
  channel's two readout banks, updated from the events that can change them,
  instead of from the role table update of the same cycle.
* The transparent test engine keeps its word offset, copy flag and current
  operation in registers, updated with the walk pointer from candidates
  worked out a cycle ahead.
* The bank injection select is compared with each engine's request in the
  request cycle and travels with the request to the bank, and the CAM copy of
  the write data has its own registered injection decision.
* The transparent test engine takes its background and inverse patterns from
  the constant tables by the registered background number, beside the
  original word select, instead of loading 110 pattern registers under the
  operation's fire condition, which the APB reference address reached
  through the arbiter's grants. The store port has its own copy of the
  reference address register, and the reference write injection flips the
  stored word without waiting for the write grant, which already enables
  that register.
* The repair allocator keeps a registered count of free entries.
* The wrapper test controller latches the mode of a grant with its current
  wrapper, so the transparent engine's grants do not wait for the select of
  the wrapper's configuration.
* The pace expiry of the bank map is a registered flag, with the pace in
  force one stage earlier.

* The register read view (``pcs_regs_view``) decodes its region in parallel
  behind a registered address. The region itself is decoded as the address is
  registered, and the wide read selects (channels, classes, banks, program
  elements) take a second copy of the word index, so the decode of the write
  and command checks keeps its own.
* The error counters find the threshold crossing from the registered count
  beside the sum. A count below a threshold has no upper bits set and cannot
  saturate, so its low 16 bits, the increment and the threshold decide it,
  and the clear only selects between the two cases at the end. The crossing
  is still registered, so the threshold interrupt keeps its four cycles.
* The accumulate engines and the bank map take their own copies of the
  initialization flag, so its fanout stays inside one unit.
* The accumulate and scrub counters keep their incremented values as wires,
  which keeps the late accept, reject and grant decisions from becoming the
  carry input of a 32-bit ripple.
* The reference word is registered before its syndrome, and the reference
  store applies write injection at the grant, with the injection address
  compared with every writer beside the arbitration, so the stored word
  drives the data pins of every macro from a register.
* The reference store drives the read address pins of its macros from a
  register of their own, apart from the access address that selects the
  segment buffer word and feeds the injection compare. Without it the layout
  size missed the clock by 640 ps with ideal clocks.
* Every bank port drives the write address pins of its 17 macros from a
  register of its own, apart from the address that the repair CAM and the
  write injection compare. Without it the full size missed the clock by
  390 ps with ideal clocks, as the 16 macro pins of each address bit slowed
  the compares that select the write data.
* The segment buffer keeps the write-back flag of the word under its
  restore pointer in a register, loaded with the flag of the word the
  pointer shows next, so the write-back request reaches the arbiter straight
  from a flop. With the 64-way lookup in front of the arbiter the full size
  missed the clock by 61 ps once the row-repair logic was added.
* The drain state of every job head is looked up in parallel. The repair CAM
  registers the write hit and data of every bank port and updates its entry
  one cycle later, and its data output forwards the pending write, so a read
  in the next cycle sees it as before. The job order loads the next
  boundary's group in the cycle after the last job of a group is taken, which
  keeps the pick off the order FIFO.

The copied registers and the incremented counts carry the ``keep``
attribute, because synthesis would otherwise join equal registers and fold
the increments back into the enables.

Physical design
---------------

The memory cell behind ``pcs_ram_1r1w`` is built from ASAP7's 1R1W
register-file macro (``fakeregfile_64x64``, 64 x 64 with a write mask,
8.36 x 28.0 um), one macro per 64 words, with both clocks on ``clk_i`` and
the mask held high. The upper address bits select the macro and the lower six
the word in it. A bank of 1,088 words takes 17 macros, the last holding the
two spare rows, and leaves nine bits of each word unused, and the reference
store takes one macro per 64 words. Arrays of 4,096
bits or less, such as the segment buffer and the FIFOs, stay in flops.

.. list-table::
   :header-rows: 1

   * - size
     - banks
     - reference words
     - macros
     - macro area (library)
   * - full (16 channels)
     - 34 x 17
     - 16,384 (256 macros)
     - 834
     - 191,256 um2
   * - layout (4 channels)
     - 10 x 17
     - 4,096 (64 macros)
     - 234
     - 54,775 um2 drawn

The macro's signal pins lie on M4 along one short edge, in groups on a
96 nm pitch, and its M4 supply rails start 96 nm in from that edge, clear of
M4's end-of-line keep-out. The 128 x 64 macro of the kit was used before and
could not be routed clean, because many of its pins lie level with its own
rails 24 nm from their ends.

The layout is made at four channels and two spares, so 10 banks and a
4,096-word reference store on 234 macros, with two more for the wrapper
transparent engine's segment buffer, from one configuration and one
SDC (``syn/layout``) through the stock OpenROAD flow. It is timed at 2.353 ns
at the slow (WC) and the fast (BC) corner, on the parasitics extracted from
the routed layout. Every port has a maximum delay of a fifth of the period
and a minimum delay of its own. The reset input is timed only from the clock
tree on, because until placement it is one unbuffered net to every register.
The core is 30 % utilized and the macros keep a 4 um halo. M4 wires must
run on their tracks, so the router reaches a macro pin only where it lies on
an M4 track. The macro placer places every macro, flipped or not, with its
pins on the tracks, so no step of the layout's own moves them.

The last layout met every criterion: every net routed, no router
violation, and setup and hold slack of +524 and +40 ps at WC and +1,254 and
+12 ps at BC on the extracted parasitics, with the routed netlist proved
equal to the RTL from the two-cycle reset. The figures are in the tools
README, section Layout results.
