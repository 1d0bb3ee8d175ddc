Pocosin-MBIST architecture
==========================

The block is built from eleven units around two memory systems. The
histogram banks are 34 memories of 1,024 x 55 bits behind one bank port
router. The reference store is one 16,384 x 55-bit memory behind an arbiter.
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
   * - any bank not in testing, during initialization
     - the router's clear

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
* ``in_slot``, ``enable``, ``length``, ``bank_valid`` and ``bank`` (map to
  engine): the context of the event in S0 in this cycle. In a boundary cycle
  this is the new slot's context, which the map precomputes in flops, so the
  path is one multiplexer deep;
* ``drained`` (engine to map): a one-cycle pulse, exactly one per boundary,
  eight cycles after it. An event in the cycle before the boundary writes the
  old bank seven cycles after the boundary, and that write is visible one
  cycle later, so no write tagged with the old bank is pending after the
  pulse.

The map updates the role table at the end of the boundary cycle. The old
accumulate bank becomes a readout bank with ``draining`` set, which keeps its
ports on the engine until ``drained``.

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
     - input register, acceptance and reject reason
   * - S1
     - t+1
     - read issue
   * - S2, S3
     - t+2, t+3
     - read in flight
   * - S4
     - t+4
     - read data, syndrome
   * - S5
     - t+5
     - correction, bank and word match against the window, youngest match
   * - S6
     - t+6
     - forwarding select and saturating increment
   * - S7
     - t+7
     - encode, clean or poisoned, error report
   * - S8
     - t+8
     - write issue, visible to reads from t+9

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

The map pushes a readout job (channel, bank, length, slot sequence) on
``pcs_job_if`` when a readout bank has drained, in boundary order and in
increasing channel order within one cycle. Pushing at drain time keeps the
boundary order only because every engine drains exactly eight cycles after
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
stage, and an APB write to a locked word writes the buffer. The write-back
runs in word order on the test engine's write slot, so APB writes keep
their priority, and a word already written back is written directly. A
scrub write-back to a locked segment is dropped.

The test engine keeps its own copy of the segment, each word re-encoded from
its corrected data, with a skip bit per word that is set when the copy read
was not correctable. Both passes walk the same pointer (background, element,
word and operation) over every background of the latched mask. The current
element and the background pattern are registered when the pointer moves, so
an operation's address and data come from one register each and the 64-word
copy. The prediction pass issues nothing and takes one cycle per operation,
one per pause element and one per element that is skipped because it runs
in the first background only. The test pass counts a pause element's length
in cycles with no request. A word with its skip bit set is passed over in one
cycle per element in either pass, so it is neither written nor read, and the
write-back restores it as read. Reads are compressed into a 55-bit MISR (x^55 + x^24 + 1). With the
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
alarm meets its 16-cycle bound.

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
still open at the end. A short run of the same bench, up to the first two
tests and two exchanges, is in the test list.

.. list-table::
   :header-rows: 1

   * - slot
     - cycles run
     - longest interval
     - target
   * - 85,000 cycles (200 us)
     - 5,835,567
     - 44.53 slots
     - 40 slots, missed
   * - 170,000 cycles (400 us)
     - 5,677,849
     - 16.70 slots
     - 40 slots, met

Both spares start their tests at reset, pass in the same cycle and are
exchanged within a few cycles of each other, and every later pair of tests
stays together. Exchanges therefore come in pairs every 157,718 cycles, which
at 85,000-cycle slots is 1.86 slots, close to the two-slot period in which a
channel's banks swap roles. Only a channel's readout bank can be exchanged,
so a bank that is the accumulate bank at one pair of exchanges tends to be
the accumulate bank at the next few, while younger banks are taken ahead of
it. Two changes outside the specified rules each met the target in the same
bench at 85,000-cycle slots: holding engine 1's first start back by 79,000
cycles gave 33.40 slots, and arming the oldest bank in service even while it
is an accumulate bank, with the exchange after its channel's next boundary
once it is read out and cleared, gave 34.82 slots. The miss is listed as a
known issue.

Timing
------

``make synth`` synthesizes the full size for the ASAP7 slow corner at
2.353 ns and times it twice: with the synthesis tool's estimate of the layout
(wires, clock tree and buffers at the ports), and with ideal clocks before any
buffering or sizing, where every high-fanout net is still driven by one cell.
Synthesis aims at 95% of the period, because the timing with ideal clocks
sees the unbuffered fanout that the estimate counts as buffered. The full
size must meet the clock by both, and ``make synth`` fails otherwise. Hold is
timed at the fast corner with ideal clocks. The last run gave:

.. list-table::
   :header-rows: 1

   * - figure
     - full size (16 channels)
   * - cells
     - 277,115, of them 50,172 registers
   * - macros
     - 400
   * - worst setup slack, ideal clocks, slow corner
     - +76 ps
   * - worst setup slack, layout estimate, slow corner
     - +133 ps
   * - worst hold slack, ideal clocks, fast corner
     - +2.1 ps, before any hold repair

Synthesis trades spare time for area, so the thinnest paths are long but not
deep in logic. With ideal clocks they are:

.. list-table::
   :header-rows: 1

   * - path
     - cause
   * - transparent test element index to the segment buffer and its valid
       bits
     - the test engine's read address, decoded from its program, can hold an
       APB write at the arbiter, and the APB write grant selects the buffer
       word
   * - initialization flag to the accumulate engines' 32-bit counters
     - the reject priority feeds a 32-bit increment in the same cycle

Longer paths were shortened already: the register read path decodes its
region in parallel behind a registered address, the reference word is
registered before its syndrome, the drain state of every job head is looked
up in parallel, the threshold crossing and the initialization flag are
registered. The repair CAM registers the write hit and data of every bank
port and updates its entry one cycle later, and its data output forwards the
pending write, so a read in the next cycle sees it as before. The job order
loads the next boundary's group in the cycle after the last job of a group is
taken, which keeps the pick off the order FIFO. The reference store applies
write injection at the grant, so the stored word drives the data pins of
every macro from a register.

The layout size (``make synth-pcs_mbist.4``) is checked by the estimate only.
It meets it with +128 ps, and misses by 522 ps with ideal clocks, where the
reference store's read address drives the address pins of its 32 macros and
the segment buffer's word select from one register.
