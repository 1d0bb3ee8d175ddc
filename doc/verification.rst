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
   * - ``tb_fuse``
     - fuse macro: programmable records (unused with a good check by
       default), a seeded random latency of 1 to ``+fuse_latency_max``
       cycles (4 by default) per word, a macro that stops answering from a
       given word, a stuck address bit, an all-zero block and acknowledges
       while the request is low; asserts the fuse handshake and checks that
       the words are read once each, in order, and none after a timeout
   * - ``tb_power``
     - the SoC's power controller for every bank: answers each request edge
       after a seeded random latency (4 to 200 cycles) between clock edges;
       per bank it can answer past the timeout, never answer, finish a
       handshake that a reset cut short, raise the acknowledge at reset or
       change it spontaneously; it checks the handshake at the pins and keeps
       per-bank times off and an edge log
   * - ``dv/model``
     - C model: SECDED in both variants, acceptance, histograms with
       saturation and poison, sequence numbers, expected packets, reference
       store, register reads and ``pslverr``, expected reports, expected march
       outcome for every fault kind of the memory model through the row table
       and the CAM, the boot outcome, and the power gating rules judged from
       the power pins and ``BANK_POWER`` and ``ROT_STATUS`` reads (pace,
       spare choice, gating, wakes, wake check outcomes, power errors by role)

Where the specification allows two outcomes (a reference write seen or not
by a packet in flight, an overrun when the readout finishes near a
boundary), the model accepts either and decides from what the design shows.
A dropped slot must then have no packet, and every event of the slot must
appear in ``CH_REJ_NOBANK``.

The behavioral memory model (``dv/models``) injects stuck-at, transition,
address-decoder, intra-word and inter-word coupling and retention faults,
row faults (a row of 32 words stuck at 0 or 1, or unwritable, in any of the
34 physical rows of a bank) and bit flips in operation, with backdoor access
by memory number.

Every top-level test waits for ``boot_done_o`` before its first slot start,
and checks that it rose at most 32 cycles after the later of the reference
clear and the end of the fuse load, and that ``fault_o`` showed the fault
code until then. The boot-test strap comes from ``+boot_test=1`` and is low
by default. ``boot_strap_edge`` changes it during boot and gives the model
its value in the sampling cycle. The testbench tells the model the cycle in
which ``boot_done_o`` rose, and the model judges slot starts and
``STATUS.init_done`` from it and ``REF_CMD`` from the end of the reference
clear.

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
       3, against an independent C implementation; every transparent test
       pattern of the specification on random words, read at its own address
       and through each one-bit address difference, decodes uncorrectable,
       and the package tables equal the specification's
   * - ``fifo``, ``sram``, ``sram_tiling``
     - unit
     - FIFO order and full and empty cases, the memory model's fault classes,
       and the macro tiling of a 1,024-word array (16 macros), a bank of
       1,088 words (17 macros, the last holding the spare rows) and the full
       reference store (256 macros): reads across every tile boundary in both
       directions with a write to the neighbouring word, the held word after
       a cycle without a read, random traffic, and the macro model's write
       mask
   * - ``accum``
     - unit
     - bursts of 1 to 9 hits, forwarding window (7), saturation, errors under
       bursts, poison, boundaries in mid-burst, drain delay (10), reject
       reasons, reset in traffic; the map stages against the testbench's
       own reading of the bin map definition: every length, k and f with
       zoom on and off, window edges, unaligned window starts at every f,
       F of zero or less, map changes at boundaries with an event in the
       boundary cycle, full-rate same-word bursts before boundaries, random
       fine bits with the reset map
   * - ``tb_bank_map``
     - unit
     - boundaries on all channels at once, overrun, exchange timing, the
       armed-bank case of the second review, an armed accumulate bank
       exchanged after its boundary, two passes in one cycle, two tests in
       flight on two engines, disable and enable, retirement, no spare,
       longest test interval with 0.85-slot tests
   * - ``tb_rotation_short``, ``tb_rotation_retire``, ``make rotation-period``
     - unit
     - the real bank map, both march engines, the router and 34 banks with
       the default program, channels driven by the testbench: a few
       exchanges in the test list (``tb_rotation_retire`` after the
       retirement below), and the longest interval between two
       completed tests of one bank at 85,000 and 170,000-cycle slots, every
       bank tested at least twice, outside CI, with two spares and again with
       one spare after bank 33 fails its first test with 17 stuck words and is
       retired (one ``march_fail`` and one ``retire``, no repair, no
       ``no_spare``, never two tests in flight after it); a miss with one
       spare is printed, not failed
   * - ``tb_router``
     - unit
     - ownership, latencies of 3 and 1 cycles, dropped illegal requests,
       injection, the 1,088-word clear of every bank with table and CAM set
       during it, row-table writes and the cycle from which they apply,
       reads and writes of a mapped row landing in its spare row (checked at
       the memory model), bad entries never matching, CAM precedence in a
       mapped row, direct march access to rows 32 and 33 past the CAM and an
       armed injection, the boot connection override, a full memory image
       compare against the bench's own reference
   * - ``tb_boot``
     - unit
     - the boot controller against stand-ins of the fuse macro, both march
       engines, the allocator and the row table, expected outcomes from the
       bench's own reading of the specification: fuse outcomes (map, bad
       spare, check failure, duplicate, all-zero block, stuck address bit,
       timeout), soft repair of one and two rows, a failing spare in use
       whose row moves, rows that do not fit going to the CAM with a passing
       and a failing retest, retirement, role assignment with and without
       live channels, boot time and counters, a reset in each phase, the
       pass-through after boot, and six random fault maps and record sets;
       the stand-ins are written by the unit's designer, so this is not an
       independent check
   * - ``tb_bank_map_ready``, ``_retired``, ``_dead``, ``_no_spare``,
       ``_testing``, ``tb_rotation_ready``
     - unit
     - the role assignment load: two ready spares exchanged before any test
       ends, one retired bank, three retired banks with channel 15 without
       banks (its slot starts give no bank, exchanges skip it), eight retired
       banks and no spare, a one-entry test queue; no test starts before
       ``init_done``
   * - ``regs_boot``, ``regs_boot_4ch``
     - unit
     - the boot registers and ``ROW_MAP`` at both sizes: reset values, read
       only, field layout, retired count, the reference window gated by the
       reference clear, alarm bit 7 enable and clear, the fuse counter and
       threshold
   * - ``readout``, ``ref_store``
     - unit
     - beat format, backpressure, invalid flag, clear and done; arbiter order,
       read-write ordering on one word, wait bound, conditional write-back,
       reads of one word written in every cycle by every writer
   * - ``tb_march``
     - unit
     - every element form against a model of the operation sequence, 45 cases,
       faults of each class, fail log and overflow, default program length,
       no bank access inside a pause, the two 42,500-cycle pauses in the
       first background only, retention inside and just beyond the hold;
       the boot program whatever the configuration holds, with no pause time
       (77,258 cycles over 34 rows, 72,714 over 32), the 34-row orders up
       and down in both addressing modes, the failing-row set for faults in
       a logical row and in each spare row, the word log without spare-row
       words, the clear of 1,088 addresses
   * - ``err_log``
     - unit
     - counters and saturation, FIFO order and loss, W1C races, alarm latency
   * - ``tb_tte``, ``tb_scrub``
     - unit
     - transparent test with APB traffic before the copy, during the test and
       during the write-back, full compare of the store, stuck-at faults
       reported by signature, every test write of all seven backgrounds equal
       to the content XOR a pattern of the specification, APB writes to the
       partner of a decoder fault kept through the write-back; scrub
       write-back against an APB write at every offset
   * - ``tb_repair``, ``tb_bank_map_repair``
     - unit
     - allocation, fit and overflow, freeing on retirement, the CAM data path
       with injection; the bank map's retest and retire decisions, with a
       directed sequence in which two failing tests end together on both
       engines, each gets a retest, and the first retest passes while the
       second fails and retires its bank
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
   * - ``rotation_wrap``, ``make rotation-period-wrap``
     - top, 16 channels
     - the rotation period with the wrapper tests running, outside CI, at
       85,000 and 170,000-cycle slots (seed 1), every bank tested twice:
       reset settings (rotation alone, the default program, spares not
       gated), events on every channel in about 8% of cycles (bursts of one
       to three on one time, a quarter of them near a drifting target) at
       4,096 bins, 90% ready on the stream, and all four wrappers under test
       with the programs' pauses kept, 0 and 2 transparent and 1 and 3 march
       until every bank has passed a test, then the other way round, the
       user reading and writing in 20% of cycles each. Passes are timed from
       ``ROT_STATUS.tests_done``, read every 64 cycles, and
       ``BANK_STATE.test_seq``. The run fails on a bank without its second
       test within 80 slots and 1,000,000 cycles, a ``WRAP_DONE`` count
       standing still for 1,000,000 cycles, a lost event or a period over 40
       slots. Measured 34.86 slots at 200 us and 18.76 at 400 us. The
       control (``make rotation-period-wrap-control``, every wrapper off,
       ``+wrappers_off``) gives the same figures to within 47 cycles, so the
       wrapper tests do not move the period. The rotation bench's 34.81 and
       18.74 slots differ by the phase of the first slots after boot, which
       start about 4,100 cycles later here, after the buffer fill. Started
       without the fill, the control gave exactly the bench's figures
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
   * - ``stress``
     - top, 16 channels
     - every channel at one event per cycle with same-word bursts and bins
       past the length, slots of 1,024, 2,048 and 4,096 bins, rotation with
       the default march program, the scrubber at its shortest interval, the
       transparent test sweeping, APB reference reads and writes, long and
       random backpressure, correctable errors planted ahead of the scrubber;
       events lost or miscounted, lost accept cycles, longest APB reference
       read wait, longest readout wait with ``tready`` high, reference bins
       against the model, the whole store read back through APB
   * - ``scrub_lock``
     - top
     - the scrubber timed to overtake the transparent test in segments of
       corrected words, so that it reads words of a locked segment before the
       engine copies them: write-backs only for reads before the lock, the
       dropped ones counted from ``ref_ce``, every word corrected by the
       engine's write-back
   * - ``tte_latch``
     - top
     - a read-only transparent program committed while a segment is under
       test, and the program with writes committed back while another is:
       stuck-at cells that only a write of the inverse finds, one in each
       segment, show that the segment in progress at each commit runs the old
       program and the next one the new
   * - ``tte_default``
     - top
     - the default transparent program from its reset values over four
       segments streamed by readout packets: every word of a segment holding
       its inverse state through the 42,500-cycle pause, every test write
       leaving the content XOR one of the specified even-weight patterns of
       backgrounds 0 and 1, APB reads of locked words, intra-word state and
       idempotent coupling faults that the content and its inverse leave
       masked found in two segments, the same faults missed in a segment
       committed to background 0 alone, the store unchanged
   * - ``two_tests``
     - top
     - both spares under test at reset on engines 0 and 1, a repaired spare
       retested on its engine while rotation is turned off before the other
       spare passes, the passed spare waiting ready, then two later tests
       started about 100,000 cycles apart by turning rotation on and off, with
       the later test's first retention pause inside the last march of the
       test on the other engine (pause edges and bank accesses timed at the
       memory model), every channel at full rate with same-word bursts
   * - ``two_tests_repair``
     - top
     - two failures ending together with rotation off, repaired in engine
       order, their retests held without a memory access until rotation is
       on again, a test started after a program commit running the new
       program and keeping it across a second commit that lands in its
       middle, the first test started after that one running the newer
       program, a failing bank
       repaired and retested on each engine, a spare retired by fail-log
       overflow, the last spare tested on engine 0 and failing, no-spare alarm
   * - ``two_tests_retire``
     - top
     - both spares failing together, retired in engine order, no-spare
       report once, histogramming with no spare
   * - ``w1c_cause``
     - top
     - an uncorrectable bank word hit by an event at 23 offsets, one cycle
       apart, around a W1C clear of the ``bank_ue`` alarm bit, and again
       around a clear of the FIFO interrupt bit: every cause reaches
       ``fault_o`` or ``irq_o`` within 16 cycles, a cause cleared leaves a
       stretch at the output one cycle shorter than the one before, down to
       one cycle, and every later cause, the one in the cycle of the clear
       first, leaves the bit set
   * - ``tte_read_through``
     - top
     - a decoder fault from word 261 onto word 5 (segments 4 and 0, address
       bit 8, through which the complement of a word would decode as
       corrected) under the default transparent program: readout and scrubber
       reads of word 261 while word 5 holds its inverse state decode
       uncorrectable on the stream (word state, invalid-point flag) and in the
       logger, alarm latency of both, no scrub write-back, every read of the
       word reaching its partner's content or a specified test state, the
       faulty word's copy read reported and the word never written, the store
       unchanged
   * - ``tte_apb_undo``
     - top
     - five decoder faults from words of segment 0 onto words of segments 1
       to 8 under the default transparent program, with APB writes to the
       partners as the lock is seen, in the retention pause, near the end of
       the test pass and after the unlock, and to one faulty word in the
       pause: every partner reads its written data clean afterwards (or
       uncorrectable, which the specification also allows), never its old
       content, the written faulty word reaches its partner's cell with its
       own fold, and no passed-over word is written back
   * - ``fuse_repair``
     - top
     - nine fused row repairs on both spares of seven banks, two of them
       spare banks, each replaced physical row stuck at 0 or 1 or unwritable,
       acknowledges while the request is low carrying records of the next
       word: ``ROW_MAP``, ``BOOT_FUSE``, ``BOOT_CYCLES``, the phases in
       ``BOOT_STATUS``, every channel an event every cycle in same-word bursts
       peaked on mapped rows over 4,096 bins with rotation, the replaced rows
       never accessed after boot and their spare rows written, no error or
       alarm
   * - ``fuse_corrupt``
     - top
     - bad check bits in a map and a bad-spare record, the all-one word, a
       blank kind, a duplicate row in the second record, a row already held
       by a bad entry, a map after a refused first record and unused records:
       the table worked by hand, ``BOOT_FUSE``, one ``fuse`` report per
       refused word with its reason, the class counter and threshold, the
       fuse alarm bit within 16 cycles of the first refused word, ``fault_o``
       at fault from reset on
   * - ``fuse_stuck_addr``
     - top
     - fuse address bit 1 stuck at 1, bit 4 at 0 and bit 0 at 1 in turn:
       every record read from another word refused as a fuse error, every
       other record loaded into its own bank and spare and no other
   * - ``fuse_all_zero``, ``fuse_all_zero_16``
     - top
     - an all-zero fuse block at 4 and 16 channels: every record refused, no
       entry, the fuse alarm, reports beyond the FIFO counted lost, boot on
       time and histogramming afterwards
   * - ``fuse_timeout``
     - top
     - a macro that never answers, and one that stops at word 7: one timeout
       report, the request dropped after 256 cycles, no word read after it,
       the records before it loaded, boot on time and histogramming through
       the loaded rows afterwards
   * - ``boot_apb``
     - top
     - APB during a boot whose slow fuse load ends about 1,700 cycles after the
       reference clear: reads, shadow writes and a commit that the first
       boundaries apply, ``REF_CMD`` refused until the reference clear ends
       and working before boot ends, slot starts and events before
       ``boot_done_o`` rejected as having no slot
   * - ``boot_status``
     - top
     - ``BOOT_STATUS`` read back to back through a boot without the boot
       test, phase 4 only while ``boot_done_o`` is high, and the boot
       registers held after boot through traffic
   * - ``boot_soft_row``
     - top
     - a stuck row found by the boot test and moved to a spare row with
       source soft, histograms through it, the faulty row never reached after
       boot
   * - ``boot_two_rows``
     - top
     - a stuck row and an unwritable row in one bank on both spare rows,
       histograms through both
   * - ``boot_three_rows``
     - top
     - three failing single words in three rows of one bank repaired from the
       CAM and retested, three stuck rows in another bank overflowing the word
       log and retiring it, histograms through the CAM words
   * - ``boot_bad_spare``
     - top
     - a fused row whose spare row has a stuck cell moved to the other spare,
       an unwritable unused spare row marked bad, a fused row on a good spare
       row and a bank with both spare rows fused to good rows kept fused and
       in service, with no retest, over faulty physical rows that the boot
       test steps over, the spare rows in use read and the replaced rows never
       reached after boot
   * - ``boot_retire_many``
     - top
     - three banks retired at boot: the highest channel without banks rejects
       its events as having no bank, counts no overrun and sends no packet,
       no-spare alarm, the other channels histogram
   * - ``boot_reset``
     - top
     - a reset in the clear, in the fuse load, in the boot test and in the
       cycle after ``boot_done_o`` rises, each with an APB access and an event
       in the first cycle after it, the table cleared by the reset in the boot
       test, and the last boot, with the boot test, as the model predicts
   * - ``boot_rotation``
     - top
     - fused rows on both spare banks with the strap low: the runtime march
       reads the spare rows in use, a stuck cell in one goes to the CAM, a
       stuck spare row in use retires its bank, the table stays as boot left
       it, histograms through the repaired bank
   * - ``boot_time``
     - top, 16 channels
     - boot of all 34 banks with the boot test and no fault, every boot
       register and the roles against the model, no alarm, and the boot time
       (``make boot-time`` prints it)
   * - ``boot_cam_order``
     - top
     - four banks competing for the CAM at boot: the first tests of banks 0
       and 1 failing in one cycle, bank 0 (engine 0) taking four entries and
       bank 1 (14 words) retired; the retest of bank 0 failing on the stuck
       row behind its bad fused spare and freeing the four entries 4,480 model
       cycles before bank 2 (engine 1) takes 13; bank 3 (six words) retired
       against the three left; the CAM read at each retirement, seen in the
       FIFO drained during boot, and every boot outcome and the order of the
       failing verdicts against the model
   * - ``boot_strap_edge``
     - top
     - 28 boots, each with one change of the boot-test strap at an offset of
       -3 to +3 cycles from its sampling cycle, both ways, after a fuse load
       that ends with the last word acknowledged and after one that times
       out: the test phase and ``BOOT_STATUS.test_run`` exactly when the strap
       was high in the sampling cycle, the fuse phase ending in that cycle,
       and for every boot with the strap sampled low and one with it sampled
       high, run to ``boot_done_o``, ``BOOT_STATUS``, ``BOOT_CYCLES``, the
       other boot registers, the alarms, the reports and the roles against
       the model given that value; the other boots are reset in the test
       phase
   * - ``fuse_timeout_boot``
     - top
     - two boots with the strap high whose fuse macro answers words 0 to 8,
       then words 0 to 2, and never the next one: map, bad-spare, blank,
       bad-check and duplicate records before the timeout loaded or refused,
       no word requested after it (``fuse_addr_o`` watched through the
       traffic), one timeout report at the silent word, the fuse alarm and
       the alarm interrupt cleared while the word waits and set again within
       16 cycles of the timeout, the threshold interrupt when the fuse
       threshold equals the fuse errors and never when it is one above; the
       boot test on the loaded table: a fused spare row with a stuck cell
       marked bad and its row moved to the other spare, rows moved onto a
       spare whose word timed out and in banks whose words were never read
       (records there would change the outcome), a stuck word sent to the CAM
       behind a fused and a bad spare, a retired bank; every boot register,
       ``ROW_MAP``, the CAM, the roles, the alarms and the reports (fuse
       reports in word order) against the model and a table worked by hand,
       then histograms through the repaired rows, the rows out of service
       never reached and the spare rows in use read; the second boot follows
       a reset 100 cycles into its unanswered word

The ``stress`` test runs 1,000,000 cycles of traffic (``+run_cycles=``
changes the length) with the default march program, retention pauses
included, and takes about 90 seconds under the simulator. Each figure is
printed on one line that begins with ``stress:``. The scrubber and the
transparent test read the store without a trace at the ports, so their read
waits are not measured there. The readout's wait is bounded by the longest run
of cycles inside a packet with ``tready`` high and no beat, and the count of
beats whose reference word the memory held in its inverse state at that
moment shows that the segment buffer was exercised.

The tests that time segments or need a sweep within their run (``tte``,
``tte_latch``, ``scrub_lock`` and ``stress``) commit the default transparent
program without its retention pause, over background 0 alone (``TTE_ELEM``
0x090, 0x620, 0x320, 0x621, 0x321 and 0x010, ``TTE_CTRL`` 0x105). With it a
segment takes 1,420 to 1,560 cycles under light traffic, against about 45,500
with the default program. ``tte_default``, ``tte_read_through`` and
``tte_apb_undo`` run the default program from its reset values, whose
retention pause holds every word of a segment in its inverse state long
enough to place readout, scrubber and APB accesses inside it. The other tests
leave the transparent test off.

``tte_read_through`` and ``tte_apb_undo`` give the C model the decoder faults
they add to the memory model: a read of the faulty address reaches the
partner's cell, whose word or a specified test state of it the model accepts
on the stream, and must then be uncorrectable. The testbench follows every
read of a faulty address at the memory with the partner's cell as it stood in
that cycle, and expects one ``ref_ue`` report with the syndrome of that read.

The boot tests give the C model each fault they add to the memory model and,
at every boot, the fuse block and the strap of the testbench. The model loads
the fuse records, runs the reset program without its pauses over the 34 rows
of every bank on two engines in bank order, applies soft repair, the CAM
handoff, the retests and the retirements, and assigns the roles. It expects
``BOOT_STATUS``, ``BOOT_FUSE``, ``BOOT_REPAIR``, ``BOOT_CYCLES``,
``BOOT_RETIRED``, ``ROW_MAP``, the CAM entries, the alarms, the reports and the
roles once the ready spares have been exchanged, and it judges the boot time
against the sum of the test operations with 64 cycles per test. Each boot
test runs at most one complete boot with the strap high (``+boot_test=1``),
and ``boot_rotation`` runs with the strap low. At four channels, boot with the
strap high took 387,503 cycles (0.91 ms at 425 MHz) with three banks retired
and no retest (``boot_retire_many``), and 459,148 cycles with one retest
(``boot_soft_row``). The model expects about 387,400 cycles without any
failure. The model also lists the failing verdicts in the order in which
they reach soft repair, with their engines and model cycles, which
``boot_cam_order`` checks against its own order. That boot, with five
failing verdicts and two retests, took 458,088 cycles against the model's
458,032.

Power gating tests
~~~~~~~~~~~~~~~~~~

The memory model keeps a power state per bank that ``tb_power`` sets: a
retained bank keeps its contents apart from cells a test chose to flip, a
bank switched off comes back with random contents, and any access to a bank
that is not on fails the test, except to a bank in service whose power a
test dropped on purpose. The power tests share a monitor
(``dv/tests/test_pwr_monitor.svh``) that reads ``ROT_STATUS`` between every
two bank registers and judges every request edge: no gating of a bank in
service, of the chosen spare or outside the pace, wakes only of the chosen
spare, the choice is the spare tested first, a gated spare reads all 1,024
words before it serves, and armings are at least the pace apart.

.. list-table::
   :header-rows: 1

   * - test
     - what it drives
   * - ``pwr_gating``
     - full traffic at 6,000-cycle slots and a pace of 4,096 cycles, 40
       exchanges
   * - ``pwr_stress``
     - the stress scenario at 16 channels with gating at a pace of 8,192
       cycles for 400,000 cycles
   * - ``pwr_wake_edge``, ``pwr_pg1_stall``
     - a wake check ending just before and after the armed bank turns idle,
       and the exchange placed at 13 offsets around a gating decision with
       3,000 cycles of backpressure
   * - ``pwr_wake_fail_cam``, ``pwr_wake_fail_retire``
     - retention flips that fail the wake check, repaired from the CAM and
       retested, or overflowing the fail log and retired
   * - ``pwr_timeout``, ``pwr_no_ack``, ``pwr_last_spare``, ``pwr_alarm``
     - late and missing acknowledges, the last spare lost, two power errors
       in one cycle, alarm latency at ``fault_o``
   * - ``pwr_live_toggle``, ``pwr_pg4_off``
     - gating turned off and on while a spare is entering or leaving
   * - ``pwr_pace_long``, ``pwr_pg5_pace``
     - the pace register above the slot at real 200 us slots, and at its
       largest with scaled slots
   * - ``pwr_reset``
     - reset in each handshake state with late answers, a bank that never
       comes up, accesses in the first cycle after reset
   * - ``pwr_retired_off``
     - retired banks switched off at boot and at runtime
   * - ``pwr_pg2_rise``, ``pwr_pg2_fall``, ``pwr_pg4_ue``
     - a spurious rise on an accumulate bank under traffic, a spurious fall
       on a retained spare, an uncorrectable error with both spares retained

The boot alarm test ``boot_alarm`` measures the alarm latency of fuse
errors, boot-test failures and retirements at boot at ``fault_o``.

Zoom histogram tests
~~~~~~~~~~~~~~~~~~~~

The TDC model draws full 15-bit times in a target mode: up to four targets
per channel, each with a spread, a share of the events and a drift per slot,
over a uniform background, with same-time bursts. In every other mode the
three fine bits are random, so every test shows that the reset map ignores
them. The sink decodes the map from ``m_axis_tuser`` on every beat and flags
a map that changes within a packet or a window start with its low f bits
set. The C model maps every event and picks every reference bin from the
specification, and ``zoom_map`` also checks the model's mapping and reference
choices against the testbench's own reading of the definition. In the
closed-loop tests a peak detector adds the fine bins back into their coarse
bins, finds the coarse peak of each packet, and a host process writes the
channel's next window from it. Every zoom test ends by comparing the model's
count of fine beats with two reference reads with the count that the peak
detector works out from each received packet's map.

.. list-table::
   :header-rows: 1

   * - test
     - what it drives
   * - ``zoom_map``
     - every length, k and f with zoom on and off, events at times 0 and
       32,767 and at W - 1, W, the window's last tick and one past it,
       unaligned window starts at every f, maps with no fine region, a map
       change at every boundary with events in the boundary cycle,
       ``CH_ACTIVE_MAP`` reads around boundaries, every counter against the
       model
   * - ``zoom_zm1``
     - full-rate same-word bursts in the last cycles of every slot, with
       the reset map and with zoom on
   * - ``zoom_zm2``
     - a closed loop that moves the window every slot under random
       backpressure, the longest reference read waits
   * - ``zoom_zm3``
     - window writes every slot while a march program and a length change
       are staged and not committed
   * - ``zoom_exchange``
     - map and length changes at every boundary while exchanges and
       overruns happen, counted after the spares' first tests end
   * - ``zoom_stress``
     - 16 channels at one event per cycle, half of them zoomed with
       same-word bursts in the fine region, rotation, the scrubber at its
       shortest interval, the transparent test, APB reference traffic,
       backpressure and gated spares; every window starts half a fine word
       past a word edge, so a fine word straddles every reference word edge,
       and the two-read beats must equal the count from the slots driven
   * - ``zoom_reset``
     - reset in mid-traffic with zoom on, an APB access and an event in the
       first cycle after it
   * - ``zoom_packet_time``, ``zoom_packet_time_16``
     - the cycles of a zoomed 4,096-bin packet with ``m_axis_tready`` high,
       and the reference reads of one slot at 4 and 16 channels
   * - ``zoom_ref_errors``
     - a correctable and an uncorrectable reference word read by several
       fine beats of one packet, logged once per read
   * - ``regs_bin_map``, ``regs_bin_map_4ch``
     - the map register's strobes and window rule, its boundary timing, the
       in-force view's latency, and that a map write commits nothing

The wrapper tests place the peak detector's four buffers (1,024 x 64, 256 x
32, 4,096 x 16 and 64 x 48, numbers 0 to 3) in memory wrappers behind
pipeline stages set per signal group by ``+mtb_stages`` or
``+mtb_request_stages``, ``+mtb_own_stages``, ``+mtb_ack_stages``,
``+mtb_rdata_stages`` and ``+mtb_err_stages``. Each buffer's user model reads
and writes it every slot, keeps its own copy, and fails the test on any read
that differs from the copy while contents-lost is clear and the read error
flag is low. A bus judge in the C model follows the pins: the wrapper served
next, grants, timeouts, drain windows, every protocol error with its report,
every march operation against the model's run of the program, and the verdict
and reports of every transparent segment against the model's run of the
segment on the specified transparent patterns. Wrapper 3
holds its 3,136 bits in flops, so the memory model's faults reach wrappers 0
to 2 only.

.. list-table::
   :header-rows: 1

   * - test
     - level
     - what it checks
   * - ``tb_mem_wrapper``
     - unit
     - the memory wrapper on a 256 x 32 array on the memory model and a
       64 x 48 array in flops, checked every cycle against a model in the
       bench: grants, descriptor, test reads and writes, release with and
       without keep, withdrawal, an acknowledge dropped in mid-test, a reset in
       each handshake state with a user read in the next cycle, read check
       failures, accesses while owned, then 40,000 random cycles
   * - ``tb_wrap_test``
     - unit
     - the wrapper test controller against behavioural wrappers behind
       unequal pipeline stages: grants, wrong descriptors, grant timeouts and
       withdrawals, late acknowledges in the drain window, answers on either
       side of the response limit and acknowledge falls on either side of the
       release limit, stray answers, reports of several wrappers in one
       cycle, a march failure through the bus, a mode change that meets a
       grant, the overdue alarm and a block reset
   * - ``tb_march_wrap``
     - unit
     - the march engine's wrapper instance on the four wrapper geometries,
       both addressing orders, random programs, fixed round trips of 0 to 16
       extra cycles, stuck-at and coupling faults, an overflowing fail log,
       abort at every cycle around a failing read, against a model in the
       bench and the C wrapper model (operations, reports in log order and
       their latency, the array after the test)
   * - ``tb_tte_wrapper``
     - unit
     - the transparent engine's wrapper instance on two geometries with round
       trips of 0 to 16 extra cycles, stuck-at, transition, cross-segment
       coupling and decoder faults, aborts in every pass, against a
       behavioural run of the program in the bench (verdict, keep, reports,
       every bus operation, the array after the restore)
   * - ``regs_wrap``, ``regs_wrap_none``, ``regs_wrap_eight``
     - unit
     - the wrapper registers, their commit, absent wrappers and the wrapper
       alarms at the register block with four, no and eight wrappers
   * - ``wrap_march``
     - top
     - march mode on the four wrappers with a short program in both orders,
       pauses skipped, and the default program with its pauses on the
       smallest, every bus operation against the model; every word reads zero
       without a read error afterwards, and contents-lost is set
   * - ``wrap_transparent``
     - top
     - transparent sweeps of every wrapper with the user's reads checked
       against its copy, user writes between request and acknowledge,
       unequal stages, and every word read back at the end
   * - ``wrap_faults``
     - top
     - stuck-at, coupling and decoder faults found by the march, logged word
       by word, with ``fault_o`` within 16 cycles of the first failing answer;
       a transition fault against the user's value in a transparent segment,
       which leaves contents-lost set (WR-3)
   * - ``wrap_check_bit``
     - top
     - a cross-segment coupling fault, a one-bit decoder fault and a retention
       fault found by the check bit at a functional read and at a copy read,
       counted and raising the alarm (WR-1)
   * - ``wrap_protocol``
     - top
     - each of the six protocol errors with its reason, counter, class and
       alarm, deadlines, and a mode change under test
   * - ``wrap_drain``
     - top
     - withdrawals racing late acknowledges with four stages each way, and a
       block reset with reads in flight, with a wrapper and a register read
       in the first cycle after it (WR-4)
   * - ``wrap_reset``
     - top
     - a reset of one wrapper in each handshake state and an acknowledge
       dropped in mid-segment, each followed by a user read in the first cycle
       after it (WR-2)
   * - ``wrap_user_early``
     - top
     - user writes between the request and the acknowledge, checked by the
       user's copy (WR-5)
   * - ``wrap_stages``
     - top
     - unequal stage counts per signal group (0, 4, 1, 3 and 2) with both
       modes (WR-6)
   * - ``wrap_overdue``
     - top
     - a wrapper that never grants until the overdue alarm, with its grant
       timeouts counted
   * - ``wrap_stress``
     - top
     - the stress traffic at four channels for 350,000 cycles with rotation,
       scrubbing, the reference sweep and all four wrappers under test: no
       event or accept cycle lost, every user read equal to its copy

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
   * - W1C clear and new cause in one cycle
     - ``w1c_cause`` (once for each register)
   * - reset in every boot phase, then an access in the first cycle after it
     - ``boot_reset`` (clear, fuse, test and done)
   * - fuse request without an answer, timed out
     - ``fuse_timeout`` (at word 0 and word 7)
   * - banks competing for the CAM at boot in a known order
     - ``boot_cam_order`` (three outcomes seen in the CAM)
   * - boot-test strap changed in its sampling cycle
     - ``boot_strap_edge`` (4, both ways, after an acknowledged and a timed-out
       fuse load)
   * - spares gated and woken at the pace
     - ``pwr_gating`` (10 banks gated)
   * - exchange placed around a gating decision
     - ``pwr_pg1_stall`` (13 placements)
   * - failing wake check
     - ``pwr_wake_fail_cam``
   * - power timeout of a rising and of a falling request
     - ``pwr_timeout``
   * - spurious acknowledge on a bank in service
     - ``pwr_pg2_rise``
   * - reset in a handshake state, then an access in the first cycle after it
     - ``pwr_reset``
   * - gating turned off while a spare is entering
     - ``pwr_live_toggle``
   * - every coarse width k (0 to 3) with accepted events
     - ``zoom_map`` (least 5,998 at seed 81)
   * - every fine width f (0 to 3) with accepted fine-region events
     - ``zoom_map`` (least 777)
   * - zoom on and zoom off with accepted events
     - ``zoom_map`` (least 15,789)
   * - slots with zoom on and no fine region (B >= L)
     - ``zoom_map`` (24)
   * - events at every window edge (W - 1, W, last tick, one past it)
     - ``zoom_map`` (least 20)
   * - fine beats with two reference reads
     - ``zoom_map`` (896)
   * - corrupted reference word under fine beats, logged once per read
     - ``zoom_ref_errors`` (18 ``ref_ce`` and 18 ``ref_ue`` at seed 90)
   * - march on every wrapper geometry
     - ``wrap_march`` (operations of each of the four wrappers)
   * - transparent sweep of every wrapper geometry
     - ``wrap_transparent`` (sweeps of each of the four wrappers)
   * - every wrapper protocol error
     - ``wrap_protocol`` (each of the six reasons with its alarm)
   * - withdrawal racing a late acknowledge
     - ``wrap_drain`` (21 withdrawals at four stages each way)
   * - wrapper reset in each handshake state
     - ``wrap_reset`` (idle, requesting and granted, each with a read in the
       first cycle after it)
   * - wrapper that never grants until overdue
     - ``wrap_overdue`` (24 grant timeouts)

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
so that no generated function holds more than one test. Every transfer
waits for its completion with a loop on the completion count's edges rather
than a level wait. Verilator gives every inlined copy of a level wait its own
trigger, checked on every evaluation, and the 1,600 or so copies took about
70% of a top-level run and 11.4 GB in the 4-channel front end.

Verilator's gate optimization is turned off for the top-level builds, because
the gate step alone took minutes there. The unit builds keep it. The
top-level builds are also compiled without assertions, because the test step
runs the same tests with every assertion under the simulator, and the
assertions took about a third of an instrumented run (``pwr_reset`` took 48
CPU-seconds with them and 31 without, under
``make coverage TESTS=smoke,commit,pwr_reset`` on 3 cores). The unit builds keep their assertions, so
that the checkers also run under a second simulator, and five unit
testbenches (``tb_bank_map``, ``tb_boot``, ``tb_repair``, ``tb_rotation`` and
``tb_router``) read their checkers' failure counts. The design's
evaluation is compiled at ``-O1``, which runs as fast as the default ``-Os``.
A C++ file in which every function is a timed process of the testbench (a
test, a fork or a bus model) or a DPI wrapper is compiled at ``-O0`` through
Verilator's slow list and its precompiled header. These processes run seldom
against the design's evaluation, and gcc compiles them about four times
faster at ``-O0`` (6 s against 24 s for one file). A file with any other code
stays at ``-O1``, and a top-level build in which no file qualifies fails. For
every build the log gives the number of files at ``-O0``, the front end's
peak memory and the CPU time, and it gives the CPU time of every test and of
the whole run. In the test step of the last CI run, 89 of the 149 fast C++
files of the 16-channel build and 81 of the 120 of the 4-channel build were
compiled at ``-O0``, and the front ends peaked at 1.2 GB (16 channels) and
0.9 GB (4 channels).

The top-level front ends start in a fixed order, the 16-channel build first.
They run together only where the run has at least 8 jobs and the available
memory holds 2 GB for each. The heavy builds compile one at a time for every
four jobs, and the unit builds at most half the jobs at once. A build has a
limit of 3,600 s and an instrumented run 1,800 s (``COVERAGE_TIMEOUT``).

The last run, of ``.ci/run`` from a fresh clone on eight cores, included every
test of the list, the wrapper tests among them, and measured the RTL as
below, with every cover point of the test plan hit.

.. list-table::
   :header-rows: 1

   * - points
     - covered
     - total
     - share
   * - line
     - 920
     - 933
     - 98.6%
   * - branch
     - 1,257
     - 1,270
     - 99.0%

Every line and branch of the memory wrapper and of the wrapper test
controller's response tracker and status is covered. The 26 points left lie
in the transparent test engine (five lines and two branches), the march
engine (four lines and two branches), the controller's scheduler and bus
master (two lines and two branches), the register block and its read view (two each),
the bank map's power unit (two branches), and one branch each in the role
assignment at boot, the error logger and the power controller. The coverage
step took 13 minutes beside the other CI steps on eight cores and 46 minutes
on two, with 4,178 and 4,340 CPU-seconds, of which about 1,990 were C++
compiles.

``make formal`` proves with SymbiYosys, without a depth bound, the bank map's
role invariants, the exclusivity of the two march engines and the exchange
rule at two channels, the power controller's handshake rules at three banks,
the router's rule that no access reaches a bank that is neither on nor in
service at four banks, the accumulate engine's write tagging and forwarding
window, and the reference arbiter's grant rules and read bound without an
assumption on the writers (``formal/README.rst``). The memory wrapper's proof
shows at 64 x 8 that the wrapper performs no test operation unless owned and
no functional access while owned, and the wrapper test controller's proof at
three wrappers that it requests one wrapper at a time, sends operations only
to the requested wrapper and requests none within a drain window; both are
unbounded and each has a cover run. The router proof also
covers the draining rule at two channels and two spares: while a bank
drains, only its owner channel's accumulate engine is selected for it, and
that engine's reads and writes are all selected. It is unbounded (k-induction
at k = 4), and its cover run reaches a draining bank read and written in one
cycle and requests to it by the readout engine, a march engine and the other
channel's engine.

Seeds
~~~~~

The unit benches whose required cases once depended on random draws reach
them by directed sequences, with random traffic around them. Each was run
once at its CI seed and at seeds 1 to 10 under the simulator, and at its CI
seed under Verilator. Before the change, ``tb_bank_map_gate_repair`` missed
two failed tests waiting together at seeds 3 and 5, five other bank map
benches missed an overrun report predicted in their last 22 cycles at one
seed each, and ``err_log`` failed its check of ``fault_o`` after
initialization at seeds 2 and 3. The bank map's other required cases are
reached at least four times at every seed from 1 to 10, except those that a
test directs by design (PG-4, a failing wake check and the urgent arming
after it), which are reached once.

.. list-table::
   :header-rows: 1

   * - tests
     - seeds run
     - simulator
     - Verilator, CI seed
   * - every ``tb_bank_map`` test (15)
     - CI seed and 1 to 10
     - 153 of 153 pass
     - 15 of 15 pass
   * - ``err_log``
     - 1 to 10
     - 10 of 10 pass
     - pass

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

The default-program campaign runs in ``tb_march_campaign``
(``dv/campaign/march/``). It holds the engine and the router, built for one
channel and one bank, with the bank's RAM wrapper over the memory model. The
testbench plays the bank map: it keeps the bank in testing, drives the start
handshake and gives the engine the program of the register reset values. One
simulator process runs a chunk of faults in turn. For each fault it removes
the previous fault, writes zero into every word, as an exchanged bank is
cleared, adds the fault, and then starts the test and waits for its done
pulse. The checkers of the engine and the router stay bound throughout.

The expected outcome comes from the march model of the C reference model,
which implements the memory model's fault rules on its own. It runs the
program with operation k in cycle k plus the pauses before it, and takes the
bank as cleared in cycle 0, so retention is predicted to the cycle for any
program whose first element writes. A run compares the verdict with the
prediction and, for a failing bank, the fail count, the overflow flag and the
logged words in the order of their first failing read. It also checks a
single ``march_fail`` report for the first logged word, and none for a pass.

``dv/campaign/march/run.py`` draws the population into the build folder with
Python's generator from seed 20261220. Fault i has class i modulo 6 (334
stuck-at and transition faults, 333 of each other class). Words, bits, stuck
values and transition directions are uniform. A decoder fault is no cell,
other cell or multiple cells in equal shares, with the partner address one
bit away. A coupling fault is an inversion, idempotent or state fault in equal
shares, with a uniform trigger and value, and its victim is a neighbouring
bit of the word (intra-word) or the same bit of a neighbouring word in the
64-word tile (inter-word). A retention fault loses a uniform value.

.. list-table::
   :header-rows: 1

   * - target
     - faults
     - fails on
   * - ``make campaign-march``
     - all 2,000, split evenly over ``JOBS`` simulator processes of at most
       500 faults
     - a disagreement with the model, a harness error or crash, or a missing
       result
   * - ``make campaign-march-ci``
     - 40, every 49th fault of the population, 6 or 7 of each class
     - the same

A detection below the 99% target is printed as a missed target and does not
fail either target. In the last run of ``make campaign-march`` (two jobs on a
loaded machine, on the RTL with zoom histograms and the wake check, with
inter-word partners inside the 64-word tile) the default program detected
all 2,000 faults, every class at 100%, with no disagreement. The retention pauses hold the zeros of each word for
43,524 to 44,547 cycles and the ones for 44,547, longer than the longest
retention time drawn, and the alternating background sensitizes the
intra-word coupling faults that solid data cannot. ``make campaign-march-ci``
took 4 seconds on two jobs. The transparent-test campaign is not part of
these targets.

Transparent-test campaign
~~~~~~~~~~~~~~~~~~~~~~~~~

``dv/campaign/tte/tb_tte_campaign.sv`` instantiates ``pcs_ref_store`` at 16
channels, with its arbiter, segment buffer and the behavioral memory model of
16,384 words, and ``pcs_tte`` with the default transparent program, which the
testbench takes from the reset values of the register header: March C- over
backgrounds 0 and 1 with one retention pause of 42,500 cycles per segment in
the first background. The APB and scrubber ports are idle.
``dv/campaign/tte/draw.py`` writes the population from seed 20261220 into
``build/campaign/tte/faults.txt``. Fault ``i`` belongs to class ``i mod 6``, so
stuck-at and transition faults have 334 faults and the other classes 333.
Within a class the address, bit, trigger, value and kind (no cell, other cell
or two cells for the decoder, inversion, idempotent or state for coupling) are
drawn uniformly, with a decoder partner one address bit away and a coupling
partner in the next bit or the next word of the same 64-word tile.

For each fault the testbench resets both units and waits for the clear, fills
the store with random data encoded at its own address by the C reference code,
adds the fault and enables the test until ``TTE_STATUS`` counts one sweep. The
sweep must lock all 256 segments in order. A sweep takes 11.6 million cycles
(about 45,300 a segment, 27 ms at 425 MHz). The fill is the last write before
the sweep, so the engine copies segment ``s`` about ``45,300 s`` cycles after
the fill. The fault counts as detected when the engine logs a signature
report, or when a word has more ECC reports on the store's report port than
the reader saw flagged responses from it, which leaves the engine's own copy
read. A reader on the readout port issues a read every eight cycles on average
(half in the locked segment, a quarter at the fault's words, the rest
anywhere), and the following is checked:

.. list-table::
   :header-rows: 1

   * - item
     - passes when
   * - read of a word the fault does not touch
     - the written data, state clean
   * - read of the word of a cell, coupling victim or aggressor
     - the written data
   * - read of either word of a decoder fault
     - within one bit of the written data of either word, of the value the
       fault makes of both, or of the fault's constant, or flagged
       uncorrectable; test data only flagged uncorrectable
   * - store word the fault does not touch, after the sweep
     - bit-identical to the written word
   * - faulty word after the sweep
     - differs in the faulty cell alone and decodes to the written data
   * - decoder fault words after the sweep
     - either written word, or the value the fault makes of both
   * - report of the engine or the store
     - in a segment that holds a word of the fault

Test data is the written data of either word of the fault XOR one of the
transparent test patterns of the program, as the interface specification lists
them for each background and its inverse, within two bits. The bench takes the
patterns from the C reference code, whose model self test checks them against
that table. A read that returns test data without an uncorrectable flag fails
the run, at any address and in any segment. This includes a read of the
faulty address itself while its partner's segment is under test, which
reaches the partner's cell in its test state because the lock works on
addresses. The specification makes every such read-through uncorrectable by
the code alone, since every pattern has even weight. Reads of test data
flagged uncorrectable are counted and listed. A two-cell fault reads the AND
or OR of both cells, and while one cell holds a test state that combination
is no test state. It is checked separately, within one bit of the
combination as stored or decoded, and counted and listed when it is not
flagged uncorrectable, because the specification leaves a read of two cells
at once outside the read-through guarantee. Any other read that none of these
rules explains fails the run.

A harness failure, a simulator that exits with an error, or a fault without
a result fails the target. A detection rate below 95% is printed as a missed
target, and every miss is printed with its class, cells and parameters.

.. list-table::
   :header-rows: 1

   * - target
     - faults
     - time
   * - ``make campaign-tte``
     - all 2,000, in ``JOBS`` simulator processes, each compiled once
     - 6,020 s with ``JOBS=4`` on a loaded machine
   * - ``make campaign-tte-ci``
     - every 49th fault, 12 in all, two of each class, full sweeps
     - 83 s with ``JOBS=2`` on a loaded machine

A fault takes 4 to 12 seconds of one simulator process, depending on the
load of the machine. The reader checks of the present bench cost more than
before, and the last full run, on four processes beside the layout build,
synthesis and other test runs, took 100 minutes. ``TTE_OPTIONS`` passes options to the runner (``--first``,
``--step``, ``--count``, ``--plusargs``).

Results of the last ``make campaign-tte``, on the RTL with zoom histograms
and the timing changes of the transparent test engine, with the default
transparent program, the even-weight patterns and the reader rule above. The
same ten faults were missed as in the run on the release 1.0 RTL:

.. list-table::
   :header-rows: 1

   * - class
     - detected
     - rate
   * - stuck-at
     - 334 of 334
     - 100%
   * - transition
     - 334 of 334
     - 100%
   * - address decoder
     - 333 of 333
     - 100%
   * - intra-word coupling
     - 325 of 333
     - 97.6%
   * - inter-word coupling
     - 333 of 333
     - 100%
   * - retention
     - 331 of 333
     - 99.4%
   * - all
     - 1,990 of 2,000
     - 99.5%

The 95% target is met, and every reader and store check passed. Ten faults
are missed, and eight of them are the cost of the even-weight patterns. Each
of the eight intra-word misses couples two neighbouring check bits (bits 49
to 54). Background 1 has bit 54 inverted to make its weight even, so bits 53
and 54 hold equal values and take equal transitions in it, and each inverse
leaves one check bit uninverted (bit 49 under background 0, bit 50 under
background 1), so that bit takes no transition in that background at all.
Idempotent and state faults between bits 49 and 50, 50 and 51, and 53 and 54
are then left masked by both backgrounds for some trigger and value
combinations. The retention miss at word 10,264 loses a 1 in bit 49 after
435 cycles: bit 49 is the bit that the inverse of background 0 leaves as it
is, so the pause, which runs in background 0, holds the content's 0 there and
never a 1. The other retention miss loses a 0 at word 21 after 1,203 cycles,
and 0 is the cell's content. Segment 0 is copied right after the fill, and
within a segment's test no word holds its content for more than a few
hundred cycles, so such a cell is found only by a copy read that comes later
than its retention time, which holds for every segment but the first. The
inter-word miss of the earlier runs, whose victim lay in the segment tested
just before, is not in this population, which draws inter-word partners
within the 64-word tile.

The run checked 2,899,859,239 reader reads. 71,875 reads in 120 faults
returned test data flagged uncorrectable, as the specification requires, and
none returned test data without the flag. In 38 two-cell decoder faults a
reader saw the combination of a word with a test state without an
uncorrectable flag, which the specification leaves outside its read-through
guarantee. These reads are counted and listed, and the README lists the
limit.

Earlier runs of the campaign, before the even-weight patterns, detected
1,998 of 2,000 faults but counted reads of a faulty address while its
partner's segment was under test instead of failing them. 38,667 of 70,632
such reads came back clean or corrected, because the complement of a codeword
decodes as corrected (syndrome 0x7c). Before that, the engine tested words
whose copy read had been corrected, and through two-cell decoder faults its
writes reached words of unlocked segments, which readers then saw in their
test state. The engine now leaves out every word whose copy did not read
clean.

Wrapper campaigns
~~~~~~~~~~~~~~~~~

``dv/campaign/wrap`` runs both campaigns on one 1,024 x 64 wrapper with 32
words per row, through the wrapper test controller and the memory test bus,
on a harness that drives the controller's configuration without the
register block. The bus stages of each signal group are parameters of the
bench, by default unequal (request 2, ownership 1, acknowledge 3, answer 2,
error 1), and the user acknowledges 3 cycles after the request.
``dv/campaign/wrap/draw.py`` draws 2,000 single faults from
seed 20261222 over the six classes of the requirements in turn, with
inter-word partners in the neighbouring word of the 64-word tile or the word
32 above or below, so that couplings cross segments. 64 row faults run beside
the population and are reported apart from it.

A march fault counts as detected by a ``march_fail`` report of the wrapper
(the march keeps its pauses), and the reports are compared with the C
model's fail list. A transparent fault counts as detected by a signature
mismatch or a copy read that fails its check bit during one sweep of the 16
segments, and the verdict is compared with the C model's run of the same 16
segments on the specified transparent patterns, so that a fault on which the
two differ fails the run. Row faults are not modelled and are not compared.
The user's data is held 43,000 cycles, longer than any retention
time, before the sweep, and after the sweep every word is read through the
user port. Check bit failures at those reads are printed apart and not
counted.

``run.py --stages R,O,A,N,E`` sets the stage counts of the request,
ownership, acknowledge, answer and error groups as parameter overrides. It
refuses a count outside 0 to 4, and a run fails if the counts that the bench
reports differ from those asked for. ``make campaign-march-wrap-stages`` and
``make campaign-tte-wrap-stages`` run the full campaign with no stages and
with four on every group, each into its own build folder, and fail if either
set misses its target or fails its harness. They are not part of CI.

.. list-table::
   :header-rows: 1

   * - campaign
     - detected
     - target
     - make target
   * - march, default program with its pauses
     - 2,000 of 2,000 (100%), 64 of 64 row faults, reports equal to the model
     - 99%
     - ``make campaign-march-wrap``
   * - march, no stages and four on every group
     - 2,000 of 2,000 (100%) and 64 of 64 row faults at each set, reports
       equal to the model
     - 99%
     - ``make campaign-march-wrap-stages``
   * - transparent, default program with its pause
     - 1,941 of 2,000 (97.05%), 64 of 64 row faults
     - 95%
     - ``make campaign-tte-wrap``
   * - transparent, no stages and four on every group
     - 1,941 of 2,000 (97.05%) and 64 of 64 row faults at each set, the
       same faults detected
     - 95%
     - ``make campaign-tte-wrap-stages``
   * - transparent, pauses skipped
     - 1,778 of 2,000 (88.90%)
     - none, the mode of a busy user
     - ``make campaign-tte-wrap-nopause``

The 59 transparent misses with the pause are two intra-word couplings,
nine two-cell decoder faults and 48 inter-word couplings. The intra-word
misses are idempotent couplings from data bit 62 to bit 63 and from bit 63
to the check bit. Bit 63 is the bit that the inverse of background 1 leaves
uninverted, so the writes that move the aggressor of either pair leave out
one combination of the two bits. With these backgrounds, and the inverse of
background 0 inverting every bit for the pause, some neighbouring pair
misses a combination whichever bit background 1 keeps. In the nine decoder
misses the faulty address reaches two cells
whose partner lies in an earlier segment, and the combined read happened to
pass its parity. Sixteen inter-word faults change a victim in a segment
already swept, which the check bit flags at the user's next read and the
next sweep's copy read finds, and 32 never change the user's data. With the
pauses skipped, 163 further retention faults are missed, those whose cell
holds the value that does not decay, as the specification states.

The march reports the same failing words for every fault with no stages,
with the default counts and with four on every group. A test takes 157,798
cycles with no stages, 157,810 with the default counts and 157,822 with four
on every group, and each set of 2,064 faults took under two minutes on two
processes. The transparent campaign detects the same faults at both sets. A
sweep with the pause takes 724,150 cycles with no stages and 724,782 with
four on every group, and each transparent set took about 18 minutes on two
processes. ``campaign-march-wrap-ci`` (24 faults and 2 row faults) and
``campaign-tte-wrap-ci`` (60 faults and 2 row faults, with the pause) run in
CI.

Mutants
-------

``dv/mutants/table.tsv`` holds 96 one-line faults drawn by
``dv/mutants/draw.py`` across the units, half in control logic: 30 of the
first draw, 18 for row repair and boot, 18 for power gating, 10 for zoom
histograms and 16 for the wrapper test, each later draw taken from the lines
changed by that work (``--since``) with a seed of its own, two from the
scrubber, and three rows that had left the table and are back (see below).
One row of the zoom draw did not build and left the table. The 16 rows of
the wrapper test draw were taken from the memory wrapper, the wrapper test
controller, both engines, the register block and the logger; the rows whose
line lies in a wrapper instance run the engine's wrapper bench. They are deliberate test bugs, applied to a copy of
``rtl/`` by ``dv/mutants/run.py``. Each row names the test that must catch
it, or the equivalence proof that shows that no test can. A mutant must pass
the simulator's compile check before its run counts, and in CI the
baselines of its tests come from the test step of the same run. CI runs the
whole table and prints the count of each outcome.

.. list-table::
   :header-rows: 1

   * - outcome
     - rows
     - measured by
   * - killed by its test
     - 88
     - ``make mutants``
   * - proved equivalent
     - 8 (m006, m020, m055, m069, m077, m083, m088, m089)
     - ``make mutants``
   * - waived
     - none
     - ``make mutants``
   * - listed as a known issue
     - none
     - ``make mutants``

Equivalence proofs
~~~~~~~~~~~~~~~~~~

``dv/mutants/proofs.list`` names each proof's checker, its scope and a
control row. A proof compares the mutated copy with the design from a reset
of two cycles, with every input free afterwards and the memories compared at
their pins. It counts only when its control, a row of the same scope that its
test kills, comes out different under the same proof in the same run, which
shows that the proof can see a fault there. The equivalence checker of the
flow proves the first three rows. At the top level it gave no answer on m069
in two attempts (see the known issues of the README), so eqy proves that row
on ``formal/mutants/pcs_inject_equiv.sv``, which connects the router and the
register block as the top does, at one channel and two spares. The
argument for m069 holds for each bank alone, but the proof at full size
was not run. An eqy part is proved with the nets at its cut free, so
``different`` from eqy can be a counterexample that the whole design never
reaches. A control is a row that a test kills, so its difference is real.

.. list-table::
   :header-rows: 1

   * - row
     - fault
     - why no test can see it
     - scope
     - control
   * - m006
     - the scrub interval's floor compare takes ``<=`` for ``<``
     - at the floor itself both arms of the select give the floor
     - ``pcs_scrub``
     - m071
   * - m020
     - the lost count's increment is cast to two bits fewer
     - the increment is only a few bits wide
     - ``pcs_err_log``
     - m016
   * - m055
     - the boot rise flag drops the acknowledge term
     - it differs only on a fall of the acknowledge before any rise after
       reset, and the synchronized acknowledge resets low
     - ``pcs_power``
     - m051
   * - m069
     - the router port's registered injection match resets to 1
     - the match is overwritten in the first cycle after reset and acts only
       with the injection arm, which the register block resets
     - router and register block
     - m065
   * - m083
     - the wrapper controller ties its transparent engine's restore done high
     - the wrapper instance of the engine counts its own restore writes and
       reads ``restore_done`` only in the store instance
     - ``pcs_wrap_test``, 4 wrappers
     - m082
   * - m088
     - the store instance of the transparent engine drives ``keep_o`` high
     - the top leaves the store instance's ``keep_o`` open
     - the store engine as the top connects it (eqy)
     - m024
   * - m089
     - the wake check's program puts the wake element in elements 1 to 15
       and zero in element 0
     - a wake check runs element 0 alone, and a zero element decodes as one
       read of background 0, as the wake element does
     - ``pcs_march``, bank instance
     - m046

Changes to the table
~~~~~~~~~~~~~~~~~~~~

Rows follow their text when lines move or files split. Three rows had left
the table when their lines were removed, and others were drawn in their
place: m009 and m030 (m031 and m032 drawn for them) and m065 (m069 drawn for
it). All three are back with their original faults, each on the line that
now does its job, and each is killed by its original test:

* m009 turns ``>=`` into ``>`` in the logger's threshold compare, which now
  compares the low bits of the count and the increment (``count_reach``).
* m030 dropped the inversion of a term of the bank map's disarm condition.
  The term (the armed bank no longer eligible) went with the disarm on
  eligibility, and the fault now drops the inversion of the rotation enable
  on the same disarm line.
* m065 turns the ``&&`` after the arm of the router port's write injection
  into ``||``. The term after it is now the registered match, which took the
  place of the taken engine write.

m041 was rewritten once: its line took its power-gated form (the taken read
for the read's source), and its old and new text followed with the same
fault. The tests of m018, m061, m065 and m067 were changed to tests that
reach their lines. m006 and m020 were waived as equivalent, and m055 and
m069 were listed as known issues because no waiver was left, before their
proofs. m070 and m071 were drawn from the scrubber, so that its proof has a
control. The draw leaves out lines that name the reset, not the statements
of a reset branch, which is where m069 lies.

Not verified
------------

* ``zoom_stress`` runs 200,000 cycles of traffic, not the 1,000,000 of
  ``stress``, and does not compare the whole reference store at its end.
* ``zoom_exchange`` changes the map and the length at every boundary while
  exchanges and overruns happen, but does not place a map change on a chosen
  exchange cycle; the model checks the map of every packet that results.
* The C model accepts, for every reference read of a beat, any value the
  word held between the end of the slot and the beat, and on a fine beat a
  word read through a decoder fault accepts any bins with an uncorrectable
  or poisoned state.
* At the top level the power monitor judges ``BANK_POWER`` against a role
  read on both sides of it, so a gating that follows the end of a test by
  fewer than four cycles is not seen there. The bank map's unit bench
  ``tb_bank_map_gate`` checks that rule cycle by cycle.
* An idle armed bank can be exchanged in its first armed cycle, so
  ``ROT_STATUS`` can show an arming for one cycle only, and register reads can
  miss it. The power monitor then finds the arming from the exchange, places
  it only within the sweep that saw the roles change (up to about 500 cycles
  at four channels), and judges no pace interval that ends at it.
  ``pwr_pg4_ue`` and ``pwr_pg4_off`` therefore start only from an arming that
  ``ROT_STATUS`` showed, and ``pwr_pg4_off`` finds the arming it waits for in
  ``ROT_STATUS`` or from a woken spare seen in service, which places it within
  one round of three register reads. Both tests failed under Verilator for
  this reason before: its random stream led to an arming of an idle bank,
  exchanged in the cycle it was armed, where the simulator's led to a busy
  one, and the test's polling missed the one-cycle arming. The design's
  armings fell on the same cycles in both, 24,000 cycles apart as the pace
  sets.
* A spare's choice is seen only in ``BANK_POWER.chosen`` and ``ROT_STATUS``,
  and a chosen spare can be exchanged in the cycle in which its wake check
  ends. ``pwr_live_toggle`` therefore takes the choice from the last
  ``BANK_POWER`` read before the spare left testing, up to about 25 cycles
  before the check ended. A choice made in those cycles is not seen, and a
  spare that then enters service is accepted only if the pace from the last
  arming seen had expired.
* The fault campaigns run only under the simulator, not under Verilator, and
  the full transparent-test campaign took 100 minutes on four processes, so
  CI runs a fixed subset of each.
* A two-cell decoder fault reads the AND or OR of a word and the partner's
  cell, which can decode as corrected with wrong data, also while the
  partner holds a test state. The specification leaves such reads outside
  its guarantee, and the transparent campaign counts and lists them (38
  faults in the last full run) instead of failing on them.
* The top-level tests of reads through a decoder fault use one-cell faults
  (reads reach the partner's cell alone) at one address bit. A fault two or
  more address bits away can alias, as the ECC document states, and is not
  tested.
* The same-cycle case of a W1C clear and a new cause is inferred at the top
  level from the stretches at ``fault_o`` and ``irq_o``, which the
  specification ties to the sticky bits. It is seen cycle by cycle only in the
  logger's unit test.
* The rotation period with one spare left is measured only on the rotation
  bench, with channels that take no events, one retirement of a spare at its
  first test and one seed. It misses the 40-slot target at 200 us slots
  (67.06 slots) and meets it at 400 us slots (33.87 slots), as listed in the
  known issues. No top-level test measures it.
* ``rotation_wrap`` measures the period at the top level with two spares
  only, one seed per slot length, without faults, gating, resets, the
  reference store's transparent test or the scrubber, and with no stages on
  the wrapper bus and a user that always grants. Its pass times are known to
  within one read of ``ROT_STATUS`` and any register sweep of the role
  sampler queued ahead of it (a few hundred cycles). Wrappers 0 and 2 cover
  10 or 11 of their 16 and 64 segments in transparent mode before the swap,
  so neither completes a transparent sweep.
* The spare that takes an exchange is now the one tested first, which closes
  the case of a spare left ready and untested with a short program;
  ``tb_bank_map_gate`` uses both spares alternately with such a program. The
  case is not rerun at the top level at seed 37 of ``rotation``.
* The power tests judge the pace and the spare choice from register reads,
  so an arming or choice that begins and ends between two reads is judged
  only by the model at the end. The cycle in which a timeout expires is not
  checked to the cycle, only the alarm within 16 cycles of the request edge
  plus the timeout.
* Not driven at the top level: a power error in the cycle of a test end, a
  wake check failure and a power error on one bank, a ``PWR_*`` commit in
  the cycle of a gating decision, a power error on the chosen spare at its
  exchange, ``gate_retired`` toggled during a handshake, and a second reset
  during the boot power phase. The bank map's unit rows
  ``tb_bank_map_faults_end`` and ``tb_bank_map_faults_spare`` drive power
  errors at test ends and on spares against stand-in engines and a stand-in
  power controller.
* ``tb_power`` and the power controller were written from one reading of
  the specification, so the cycle-level choices they share (the timeout
  boundary, the first cycle of the boot phase, a spurious change in the
  cycle after a request edge) are not checked independently; the top-level
  tests check them only within their tolerances.
* The acknowledge in ``tb_power`` never changes near a clock edge, so the
  synchronizer's metastability is not exercised.
* The arming entry window (no arming within five cycles of an exchange into
  service) is checked in the bank map checker, proof and testbench, but the
  search already sees roles and ages of one cycle, so those checks cannot
  fail with the present search.
* ``rotation`` checks that a suspect bank goes first by the order in which
  banks leave service, because an arming can show in ``ROT_STATUS`` for one
  cycle only. It cannot see a wrong arming that begins and ends between its
  read of the suspect flag and its first read of the roles, and it relies on
  a test lasting longer than one pass over the role registers.
* The boot model takes every bank's memory as cleared long before its first
  boot test, with an unwritable row holding power-up data. A fault whose
  outcome depends on the power-up contents, on the order of the clear or on
  a leak between the clear and the first test is outside its prediction, and
  the boot tests use stuck cells and stuck or unwritable rows.
* The model orders failing verdicts by the operation counts of the tests.
  Two failures that reach soft repair within 64 cycles of each other are
  refused as unpredictable, and so is a tie, except for two first tests
  started together before any failure.
* ``tb_boot`` checks the boot controller against stand-ins written by its
  designer, whose engine logs failing words in ascending address order, so
  it is not independent of the RTL. Its cases keep the CAM from running out
  during boot on purpose.
* Outcomes that depend on the order of CAM allocations at boot are tested
  by ``boot_cam_order`` alone, on one fault map at four channels: a tie of
  the first two tests, a failed retest that frees its entries 4,480 model
  cycles before the next allocation, and a later bank that does not fit.
  Failing verdicts closer together than the model's window, ties after
  other histories, and which entry numbers the allocator reuses (the
  specification leaves them free) are not tested.
* The strap ``boot_test_i`` is changed during boot by ``boot_strap_edge``
  alone, once per boot and within three cycles of its sampling cycle, with
  the fuse macro answering every word after five cycles. A pulse, several
  changes in one boot and a change around a load that times out after word
  0 are not driven. In that test only one boot with the strap sampled high,
  after an acknowledged last word, runs to its end.
  ``BOOT_STATUS`` is read every four cycles, which places the end of the
  fuse phase only to within a read. ``tb_boot`` changes the strap only
  between the clear and the fuse load.
* The boot test after a fuse timeout runs to its end in
  ``fuse_timeout_boot`` alone, with the strap high throughout, timeouts at
  words 9 and 3 of 20 and two fault maps at four channels, and its whole
  outcome is checked against the model. A boot test after a timeout at word
  0 or at the last word, or at sixteen channels, and a reset at any other
  point of an unanswered word than 100 cycles into it are not run. The
  boot time after the timeout is judged against the model's estimate within
  its tolerance of about 1,000 cycles, as in the other boot tests. The
  timeout alarm is seen through ``ALARM_STATUS`` and ``IRQ_STATUS``, each
  read every nine cycles, not at ``fault_o``, which shows the fault code for
  the whole boot.
* The fuse alarm's 16-cycle latency is checked through ``ALARM_STATUS``
  (5 cycles after the refused word), not at ``fault_o``, which shows the
  fault code for the whole boot.
* The boot tests run at four channels, except ``boot_time`` and
  ``fuse_all_zero_16`` at sixteen. A runtime march covers a mapped spare row
  through its logical row only, so an unmapped spare row is not tested after
  boot, by design.
* The ``stress`` thresholds assume its default length of 1,000,000 cycles.
* Verilator builds the top-level testbench with its gate optimization off,
  which it warns may cause ordering problems. In the last CI run every test
  of the list passed under both simulators, under Verilator in the coverage
  step, where the top-level tests run without assertions.
