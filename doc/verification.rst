Verification
============

The block is verified against the interface specification by a
SystemVerilog testbench with a C reference model over DPI-C. The model and
the top-level tests are written from the specification, without reference
to the RTL. The hardest units also have testbenches of their own, each
with an independent model in the testbench. Expected values always come from
a model, never from the design. Two Murphi models check the bank handover and
the accumulate pipeline (``model/README.rst``).

Every test runs under the project simulator (``make test``) and compiles and
runs under Verilator (``make test-verilator``), with the bound checkers of
``rtl/sva`` active. Every test has a cycle watchdog, prints what it measured
and ends with ``PASS`` or ``FAIL``.

Testbench
---------

``dv/tb/tb_top.sv`` instantiates ``pcs_mbist`` with the behavioral memory
model behind every RAM wrapper and selects a test with ``+test=``. Its
components:

.. list-table::
   :header-rows: 1

   * - component
     - job
   * - ``tb_tdc``
     - TDC front end: per-channel events, uniform, peaked (same-word bursts) or
       every cycle, slot starts aligned or at random phases
   * - ``tb_axis_sink``
     - peak detector: random and long backpressure, AXI4-Stream rules, every
       packet compared with the model
   * - ``tb_safety``
     - safety island: ``fault_o`` always a valid dual-rail code after reset,
       alarm times
   * - ``tb_apb_master``
     - APB4 master; addresses and fields come from ``sw/pcs_regs.h`` through
       DPI getters, so the header is checked by every test
   * - ``tb_monitor``
     - scoreboard: every accepted event counted once, reject and poison
       counters, role invariants from ``BANK_STATE`` snapshots
   * - ``tb_sram_probe``
     - bound into the memory model, times corrupt reads for the alarm latency
   * - ``dv/model``
     - C model: SECDED in both variants, acceptance, histograms with
       saturation and poison, sequence numbers, expected packets, reference
       store, register reads and ``pslverr``, expected reports, expected march
       outcome for stuck-at and transition faults

Where the specification allows two outcomes (a reference write seen or not
by a packet in flight, an overrun when the readout finishes near a
boundary), the model accepts either and decides from what the design shows.
A dropped slot must then have no packet, and every event of the slot must
appear in ``CH_REJ_NOBANK``.

The behavioral memory model (``dv/models``) injects stuck-at, transition,
address-decoder, intra-word and inter-word coupling and retention faults and
bit flips in operation, with backdoor access by memory number.

Tests
-----

.. list-table::
   :header-rows: 1

   * - test
     - level
     - what it checks and measures
   * - ``secded``
     - unit
     - every single and double error, poison, address folding at distance 1 to
       3, against an independent C implementation
   * - ``fifo``, ``sram``, ``sram_tiling``
     - unit
     - FIFO order and full and empty cases, the memory model's fault classes,
       the macro tiling's read hold
   * - ``accum``
     - unit
     - bursts of 1 to 9 hits, forwarding window (7), saturation, errors under
       bursts, poison, boundaries in mid-burst, drain delay (8), reject
       reasons, reset in traffic
   * - ``tb_bank_map``
     - unit
     - boundaries on all channels at once, overrun, exchange timing, the
       armed-bank case of the second review, disable and enable, retirement,
       no spare, longest test interval
   * - ``tb_router``
     - unit
     - ownership, latencies of 3 and 1 cycles, dropped illegal requests,
       injection, initialization clear
   * - ``readout``, ``ref_store``
     - unit
     - beat format, backpressure, invalid flag, clear and done; arbiter order,
       read-write ordering on one word, wait bound, conditional write-back
   * - ``tb_march``
     - unit
     - every element form against a model of the operation sequence, 42 cases,
       faults of each class, fail log and overflow, default program length
   * - ``err_log``
     - unit
     - counters and saturation, FIFO order and loss, W1C races, alarm latency
   * - ``tb_tte``, ``tb_scrub``
     - unit
     - transparent test with APB traffic before the copy, during the test and
       during the write-back, full compare of the store, stuck-at faults
       reported by signature; scrub write-back against an APB write at every
       offset
   * - ``tb_repair``, ``tb_bank_map_repair``
     - unit
     - allocation, fit and overflow, freeing on retirement, the CAM data path
       with injection; the bank map's retest and retire decisions
   * - ``regs_inject``
     - unit
     - re-arming fault injection in the cycle of a fire, and a fire in the
       cycle after an arm
   * - ``model_selftest``
     - model
     - the C model against hand-worked cases
   * - ``smoke``
     - top
     - identification, ``pslverr`` rules, two exact packets
   * - ``full_rate``
     - top, 16 channels
     - every channel at one event per cycle with same-word bursts, rotation
       running; lost accept cycles, exchanges, banks tested
   * - ``rotation``
     - top
     - every bank through testing, suspect first, a failing spare retired,
       the last spare failing, no-spare alarm, histograms still exact
   * - ``backpressure``
     - top
     - long stalls, overruns and dropped slots, tests during stalls
   * - ``commit``
     - top
     - length and enable commits at offsets -1 to +2 from a boundary, events
       in the boundary cycle, a length change on an exchanged bank
   * - ``dr1_drain``, ``dr2_disable``, ``dr4_ref_race``, ``dr5_poison``,
       ``dr8_ref_wait``
     - top
     - the design-review cases of the same number
   * - ``ecc_errors``
     - top
     - corrected and uncorrectable words, injection registers, FIFO, counters,
       thresholds, alarm latency
   * - ``reset_traffic``
     - top
     - reset in mid-traffic, then an access, an event and ``tready`` in the
       first cycle after reset
   * - ``random_init``
     - top
     - memories and flops from random values before reset
   * - ``tte``
     - top
     - transparent test over live traffic, APB writes to the segment under
       test in every phase, no inverted reference bins in packets, bit-exact
       store afterwards, single, double and stuck-at faults, alarm latency
   * - ``scrub``
     - top
     - corrected words written back, interval, APB writes racing the
       write-back from 8 cycles before to 12 after the read
   * - ``repair``
     - top
     - a spare with five stuck words repaired, retested and used with exact
       histograms, a bank that does not fit retired, a failed retest
   * - ``regs_reset_values``, ``regs_reset_values_4ch``
     - top
     - every register's reset value and access type at both sizes, every
       unmapped address, every ``pslverr`` case, byte strobes
   * - ``regs_commit``
     - top
     - commit against slot starts at c-1 to c+2 with events around the
       boundary, global values at the lowest channel
   * - ``regs_first_cycle``
     - top
     - access and event in the first cycle after reset, reset in every phase
       of an access
   * - ``regs_fault_path``
     - top
     - forced fault, alarm enables, W1C, interrupts, injection, FIFO and
       counters over APB

Cover points
------------

Each point is counted by the test named and printed in its log.

.. list-table::
   :header-rows: 1

   * - point
     - test
   * - forwarding over the whole window (window depth measured)
     - ``accum``
   * - read and write of one word in one cycle, read replaced
     - ``accum`` (2,065 at seed 1)
   * - boundary on every channel in one cycle
     - ``tb_bank_map`` (369)
   * - exchange of a disabled channel's bank and of a second readout bank
     - ``tb_bank_map`` (116 and 79)
   * - armed bank read out and cleared in its boundary cycle
     - ``tb_bank_map`` (36)
   * - overrun and dropped slot
     - ``tb_bank_map``, ``backpressure`` (51)
   * - swap falling due while readout is stalled
     - ``backpressure``, ``dr2_disable``
   * - last spare failing its test
     - ``rotation``
   * - length change landing on an exchange
     - ``commit``
   * - APB reference write against a readout read at every offset
     - ``dr4_ref_race``, ``ref_store``
   * - scrub write-back racing a write to the same word
     - ``ref_store`` (65 of 1,719 dropped)
   * - FIFO full and reports lost
     - ``ecc_errors``, ``err_log``

Coverage and formal proofs
--------------------------

``make coverage`` compiles every testbench of the list once under Verilator
with line and branch points, runs every test, merges the points of the RTL by
module and fails below 90% for lines or branches, on a failing test that is
not in ``dv/known_issues.list``, or on a cover point without a count. The
testbench, the memory models and the bound checkers are not measured.
Exclusions and their reasons are in ``dv/coverage/exclusions.txt``, and
``coverage_off`` regions in the RTL take the comment above them as their
reason. ``make ci`` runs the target.

Each size of the top-level testbench is built once and shared by its tests,
under ``make coverage`` and ``make test-verilator`` alike. Each test runs as a
process of its own and the APB master drives every transfer from one process,
so that no generated function holds more than one test. Verilator's gate
optimization is turned off and the C++ is compiled at ``-O1``, because the
gate step alone took minutes on the top level and ``-O1`` runs as fast as
the default ``-Os``.

The last run included the top-level tests and measured the RTL as below.

.. list-table::
   :header-rows: 1

   * - points
     - covered
     - total
     - share
   * - line
     - 458
     - 460
     - 99.6%
   * - branch
     - 647
     - 654
     - 98.9%

The points left are the APB reference write and read waiting for a busy
store, the default arm of the APB state machine, two TTE shadow register
write conditions, the saturation of the lost report counter, the march
engine's clamp of an operation count the registers cannot commit, and the
transparent test's pause element and its default state. The run took 7.5
minutes with four jobs on a shared 8-core machine (30 CPU minutes), of which
6.5 minutes were the 16-channel top-level build. It failed because the
``backpressure`` test fails, so its count of bank tests passed during a stall
is zero (see Not verified).

``make formal`` proves with SymbiYosys, without a depth bound, the bank map's
role invariants and exchange rule at two channels, the accumulate engine's
write tagging and forwarding window, and the reference arbiter's grant rules
and 64-cycle read bound (``formal/README.rst``).

Fault campaigns
---------------

Each campaign runs 2,000 single faults drawn from one fixed seed, one fault
per run, and prints every miss with its class, cells, addresses and
parameters, and the detection rate by class. The six classes of the memory
model have equal shares of the population: stuck-at, transition, address
decoder, intra-word coupling, inter-word coupling and retention. Bit flips in
operation are not march faults and are left to the ECC tests.

A retention fault loses its cell's value once the cell has gone without a
write for a time drawn log-uniformly between 425 and 42,500 cycles (1 us to
100 us at 425 MHz) from the campaign's seed. The range follows from the
rotation budget. Within 40 slots of 200 us, two spares leave each bank about
100 to 150 us of hold per data state, so a cell that leaks more slowly than
100 us, yet within a live hold of up to two slots, cannot be reached by any
march within the budget. Such cells are left to in-line correction and the
error counters, as the interface specification states. This rule was fixed
before either campaign first ran and is not changed after results are seen.

The default-program campaign places each fault in one full bank of 1,024
words, tested by the real march engine and bank router with the default
program, and counts the fault detected when the engine's verdict is fail.
The C model's expected outcome for the fault map is compared with the
verdict, and a disagreement fails the run. The transparent-test campaign
places each fault in the full 16,384-word reference store, filled with
random words with valid check bits, while the transparent test sweeps the
whole store. The fault counts as detected when the engine reports it, by a
signature mismatch or an ECC report from its own reads. Every run also checks
that the store is bit-identical afterwards apart from corrected words, and
that no reader saw inverted data.

Mutants
-------

``dv/mutants/table.tsv`` holds 30 one-line faults drawn by
``dv/mutants/draw.py`` across the units, half in control logic. They are
deliberate test bugs, applied to a copy of ``rtl/`` by ``dv/mutants/run.py``,
and each names the test that must catch it. The units listed in
``dv/mutants/enabled.list`` run in CI.

Not verified
------------

* The fault campaigns of the default and transparent programs are not
  built, so DR-9's campaign and the detection targets are open.
* A scrub write-back dropped because its segment is locked, and the
  transparent program latched between segments, are not exercised at the top
  level.
* A W1C clear in the same cycle as a new cause is covered in the logger's
  unit test only.
* Rotation at slots of 200 us with the default program is measured with the
  bank map's testbench and a march engine stand-in, not at the top level,
  because 40 slots of 85,000 cycles on 16 channels is too long for CI.
* The cover point of a swap falling due while readout is stalled has no
  count from ``backpressure``, so ``make coverage`` fails. That test, the
  model self test and three register tests fail under both simulators
  since the default program took its retention pauses, and are listed in
  ``dv/known_issues.list``.
