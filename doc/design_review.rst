Design review
=============

The architecture plan was reviewed against the requirements alone before
any RTL was written. A second reading of the plan against the requirements
added three cases (SR-1 to SR-3). Each row gives the failing case,
its severity, the fix, and the test or run that covers it. A covering test
marked "not in the suite" is planned and does not exist yet.

.. list-table::
   :header-rows: 1
   :widths: 6 34 8 30 22

   * - id
     - failing case
     - severity
     - fix
     - covering test or run
   * - DR-1
     - Hits in the last cycles before a boundary write the old accumulate bank
       after the router has handed its write port to the readout engine, so
       they are lost.
     - serious
     - The old bank keeps a draining flag until the engine reports that its
       last write is visible, and the router keeps its ports on the engine
       meanwhile. Read out and cleared, and ready, are reported only once the
       last clearing write is visible.
     - ``dr1_drain`` (top level), ``tb_accum`` boundary in mid-burst,
       handover Murphi model
   * - DR-2
     - A disabled channel's last slot, queued behind a stalled readout, is
       exchanged into testing and overwritten by the march.
     - serious
     - A bank is exchanged only when idle (drained, read out and cleared, no
       packet waiting), never in a boundary cycle of its channel.
     - ``dr2_disable`` (top level), ``tb_bank_map``, handover Murphi model
   * - DR-3
     - APB writes to a segment under transparent test are overwritten by the
       copy pass or dropped during the restore.
     - serious
     - A valid bit per buffer word, set by the copy or an APB write. The copy
       skips valid words, reads of valid words use the buffer, and writes
       during the restore reach the memory.
     - ``tte`` (top level), ``tb_tte``
   * - DR-4
     - A reference read meets a write to the same word and returns random or
       stale data, and a scrub write-back can then overwrite an APB write.
     - serious
     - The arbiter holds a read while a write to its word is waiting or in
       flight, and drops a scrub write-back that raced a write.
     - ``dr4_ref_race`` (top level), ``tb_ref_store``
   * - DR-5
     - A forwarded word loses its poisoned state, so a double-bit error under
       a burst is written back as a valid codeword with a wrong bin.
     - serious
     - The word state travels with forwarded data, a poisoned or uncorrectable
       source is written back poisoned, and every such hit is a poisoned hit.
     - ``dr5_poison`` (top level), ``tb_accum``, pipeline Murphi model
   * - DR-6
     - The event in a boundary cycle is judged with the old slot's length or
       enable.
     - serious
     - A registered pending copy of each channel's next configuration is
       applied to the boundary-cycle event.
     - ``commit`` (top level), ``tb_accum`` reject reasons
   * - DR-7
     - A signature-based transparent test cannot raise the alarm within 16
       cycles of the first corrupt read.
     - accepted in part
     - The budget for the transparent test counts from the signature compare,
       which follows the last test read. Uncorrectable words read by the test
       engine raise the alarm like any other.
     - alarm latency in ``ecc_errors``; signature alarm 8 cycles after the
       last test read in ``tte``
   * - DR-8
     - Continuous readout starves the scrubber and transparent test for
       16,384 cycles.
     - serious
     - A read that has waited 32 cycles is granted next, so no read waits more
       than 64 cycles.
     - ``dr8_ref_wait`` (top level), ``tb_ref_store`` wait bound
   * - DR-9
     - A segment-local transparent test misses address-decoder faults whose
       partner lies outside the segment.
     - serious
     - The word address is folded into the reference check bits, so a word
       read through a wrong address decodes as uncorrectable.
     - ``tb_secded`` address folding, ``tte`` stuck-at fault; the transparent
       fault campaign is not in the suite
   * - DR-10
     - With one spare, waiting for a boundary after arming makes one test take
       up to two slots, so rotation exceeds 40 slots.
     - serious
     - The exchange takes place as soon as the armed bank is idle.
     - ``rotation`` (top level), ``tb_bank_map`` test interval
   * - SR-1
     - An armed readout bank finishes its clear in the cycle of its channel's
       boundary, becomes the accumulate bank, and is still idle in the next
       cycle, so it is exchanged into testing and the boundary-cycle event is
       lost.
     - serious
     - The armed bank must still be eligible in the exchange cycle, and a
       boundary of its channel drops the arming.
     - handover Murphi model (counterexample without the fix),
       ``tb_bank_map``
   * - SR-2
     - The default program leaves about 1.2 us of retention pause per cell
       state, while live words hold data for a slot of up to 1 ms, so a cell
       that leaks in 50 us passes every test.
     - serious
     - Pause elements can run once, outside the background loop (element
       bit 3). The retention times of the memory model are to be set from live
       hold times, independent of the program.
     - not built: default program and fault campaign not in the suite
   * - SR-3
     - Fourteen even-weight 7-bit address columns span only six dimensions,
       so each reference address aliases with 255 others and a decoder fault
       between two of them reads clean.
     - serious
     - The columns are chosen so that addresses that differ in one, two or
       three bits never alias. The ECC document states the remaining
       aliasing. A check of aliasing addresses in other segments by the
       transparent test engine is not built.
     - ``tb_secded`` alias checks
