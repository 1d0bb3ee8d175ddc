Design review
=============

The architecture plan was reviewed against the requirements alone before
any RTL was written. A second reading of the plan against the requirements
added three cases (SR-1 to SR-3). The change to two bank tests in flight with
retention pauses was reviewed the same way before its RTL was merged, and
added TR-1 to TR-6. The transparent-test campaign added TR-7, and the review
of the changes after the first release candidate added RR-1 and TR-8, and the
review of power gating of idle spares added PG-1 to PG-5, the review of
zoom histograms added ZM-1 to ZM-4, and the review of the test of the peak
detector's buffers through a memory wrapper added WR-1 to WR-6. Each row gives the failing case,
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
       flight, and drops a scrub write-back that raced a write. Once a read
       has waited 32 cycles, further writes to its word wait for it, so
       writes in every cycle cannot starve it.
     - ``dr4_ref_race`` (top level), ``ref_store`` (one word written in every
       cycle), arbiter proof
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
     - ``tb_secded`` address folding, ``tte`` stuck-at fault,
       ``make campaign-tte`` (every decoder fault found)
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
     - The default program holds each solid data state for 42,500 cycles
       (100 us) in pause elements that run in the first background only, and
       two march engines test both spares at once so that the pauses fit the
       rotation budget. Retention times of the campaigns are drawn from 1 us
       to 100 us, and slower leaks are a stated limit of the specification.
     - ``make campaign-march``, ``tb_march`` pause checks, ``two_tests``,
       ``make rotation-period``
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
   * - TR-1
     - Both spares start at reset and pass together, so exchanges come in
       pairs 1.86 slots apart, close to the two-slot period of a channel's
       role swap. Only readout banks could be armed, so an oldest bank that is
       the accumulate bank at several pairs in a row waits past 40 slots
       (44.5 slots measured at 85,000-cycle slots).
     - serious
     - The oldest bank in service is armed whatever its role, stays armed
       across its channel's boundaries, and is exchanged once it is an idle
       readout bank.
     - ``make rotation-period``, ``tb_bank_map``, ``tb_bank_map_repair``
   * - TR-2
     - With one spare left after a retirement, tests run one at a time, so
       33 banks take about 62 slots of 200 us.
     - serious
     - None in this design: the period with one spare is a listed miss of
       the 40-slot target. Shorter pauses would lose retention detection.
     - ``make rotation-period`` (67.06 slots at 200 us, 33.87 at 400 us),
       listed in the known issues of the README
   * - TR-3
     - Two banks pass in one cycle. The first is exchanged in, and an arming
       based on ages four cycles old names it as the oldest bank and pulls it
       straight back into testing.
     - serious
     - A bank that enters service by an exchange is not armed for five
       cycles, and the search sees roles and ages of one cycle.
     - ``tb_bank_map`` directed case, bank map checker
   * - TR-4
     - A retirement report waits behind up to 15 repair reports of the
       previous allocation on one report port, so the alarm comes later than
       16 cycles after the decision.
     - not a fault
     - The retirement goes out on the bank map's own report port in the
       cycle after the verdict, and the repair reports on the allocator's.
       The logger takes every port in every cycle.
     - bank map checker and proof (retirement reported in the next cycle),
       ``tb_bank_map``
   * - TR-5
     - A commit for one channel applies global shadow values that software
       is still editing, and a retest latches whatever program is in force.
     - accepted
     - The commit rules already say that a boundary applies the shadow
       values as they stand, and a test latches the program in force at its
       start. Software writes the program before the commit.
     - ``two_tests_repair`` (program kept across a commit)
   * - TR-6
     - Verdicts in completion order can retire a bank whose words would have
       fitted once another bank's retest fails and frees its entries.
     - accepted
     - Two faulty banks in flight are rare, and the freed entries serve later
       banks.
     - ``two_tests_repair``
   * - TR-7
     - Through an address-decoder fault, the transparent test's inverse
       writes to a word of the locked segment land in a word of another
       segment, which a reader then sees in its inverted test state.
     - serious
     - A word whose copy read was not clean, as a word read through the
       wrong address is, is left out of the test.
     - ``make campaign-tte`` (a reader seeing test data fails the run),
       ``tb_tte``
   * - RR-1
     - Through an address-decoder fault, a read of a word in another segment
       reaches a cell of the locked segment in its test state. The complement
       of a codeword has the odd syndrome 7'h7c, so the read decodes clean or
       corrected with wrong data. A read guard on the syndrome would also flag
       ordinary single-bit errors in neighbouring segments.
     - serious
     - No guard. Every transparent test pattern has even weight and a
       syndrome that is neither zero nor an address column, so a test state
       read at its own address or through one wrong address bit decodes
       uncorrectable.
     - ``secded`` (every pattern on random words at its own address and
       through each one-bit address difference), ``tb_tte`` (every test
       write is a specified pattern), transparent test engine checker,
       ``tte_read_through``, ``make campaign-tte``
   * - TR-8
     - Under a decoder fault from word A onto word B of another segment, A's
       copy read is uncorrectable and A is passed over, but the write-back of
       A's buffered word lands in B's cell with B's old content and undoes an
       APB write to B, which then reads clean with stale data.
     - serious
     - The write-back passes over a word whose copy read was uncorrectable
       unless APB wrote it during the lock. No other client writes a locked
       word, so the memory word is left as it was read. A word that is written
       back through the fault carries A's fold and reads uncorrectable at B.
     - ``tb_tte`` (APB writes to the partner of a decoder fault while the
       faulty word's segment is locked), segment buffer checker,
       ``tte_apb_undo``
   * - RR-2
     - A spare row that holds a fused repair fails later. The failing
       physical row is a spare row, which the row field of a record cannot
       name, and mapping the logical row onto the other spare as well gives
       two entries for one row.
     - serious
     - A failure in a spare row in use marks that spare bad and returns its
       logical row to the failing set, which then takes the other spare if it
       is free and good. Fuse records can mark a spare row bad. The router's
       checker asserts that no bank has two usable entries for one row.
     - ``boot_bad_spare`` (a fused row whose spare row is stuck moves to the
       other spare as a soft repair, and an unused faulty spare is marked
       bad), ``tb_boot``, router checker
   * - RR-3
     - Fuse records did not depend on their fuse word address, and an
       all-zero word passed its check. A stuck fuse address line loads
       another bank's repairs, and an unpowered fuse block loads nothing,
       both without an error.
     - serious
     - The check bits are the payload XOR the fuse word address, with the
       payload's parity and its inverse on top, so every record read from
       another address fails, and the all-zero and all-one words fail at
       every address.
     - ``fuse_stuck_addr`` (address bit 1 stuck at 1, bit 4 at 0 and bit 0
       at 1),
       ``fuse_all_zero`` (4 and 16 channels), ``fuse_corrupt``, ``tb_boot``
   * - RR-4
     - The review counted one march engine and a boot test of 5.8 ms for 34
       banks.
     - minor
     - There is one engine per spare, so two banks are tested at a time and
       the estimate is 17 rounds of about 78,000 cycles (3.1 ms). Most
       top-level tests run with the boot-test strap low.
     - ``make boot-time`` (full size, strap high)
   * - RR-5
     - The first boot test reached a spare row in use twice, through its
       logical row and again as spare row ``32 + s``, so an element read at
       one address what it had just written at the other. Every good fused
       spare failed at every boot with the strap high, was marked bad and
       moved, and a bank with both spares fused was retired.
     - serious
     - The test row ``32 + s`` of a spare in use is stepped over, so the
       spare row is tested once, through its logical row, and the row it
       replaced is never accessed (testing it would fail every healthy
       fused bank on its bad row). A failing logical row under an entry in
       use marks that spare bad.
     - ``boot_bad_spare`` (two banks with good fused spares keep them),
       ``tb_march`` (skipped rows), ``tb_boot``
   * - PG-1
     - The spare woken for an arming was gated again at once, because the
       pace timer restarts at the arming. Under readout backpressure each
       exchange cost two paces (about 74 slots at 1 ms), and an exchange in
       the cycle of a gating decision put a bank that was going off into
       service.
     - serious
     - Only a ready spare that is not chosen for the next exchange is gated,
       no gating is decided while an armed bank waits for its choice, and the
       exchange needs the chosen spare ready and on, so a gating decision and
       an exchange never take the same bank in one cycle.
     - ``pwr_pg1_stall`` (exchange held by backpressure for 3,000 cycles
       while the pace runs, exchange placed at 13 offsets around the cycle
       in which a gating falls due), ``tb_bank_map_gate``, bank map checker
       (chosen spare never gated, on at its exchange)
   * - PG-2
     - An acknowledge that changed without a request left the bank
       unusable: on a bank in service, events could be lost or reach an
       unpowered bank without an invalid flag; on a retained spare, a
       spurious fall left the wake waiting for a rise that never came, with
       no timeout and no alarm, and rotation stopped silently.
     - serious
     - The timeout counts from request edges only. A spurious acknowledge is
       a power error that freezes the request. A spare with it is retired and
       the next one chosen. A bank in service keeps being accessed, becomes
       suspect, flags every packet read from it invalid, is armed first and
       is retired when it leaves service.
     - ``pwr_pg2_rise`` (spurious rise on an accumulate bank under full
       traffic), ``pwr_pg2_fall`` (spurious fall on a retained spare),
       ``tb_power``, ``tb_bank_map_faults_service``,
       ``tb_bank_map_faults_spare``
   * - PG-3
     - After a reset during entering, the power controller finished the
       handshake it had seen. Boot found every acknowledge low, cleared the
       bank, and the bank then went off under it and came back with random
       contents in a channel role.
     - serious
     - Boot starts with a power phase that waits until every synchronized
       acknowledge has stayed low for 1,024 cycles, following any late rise
       until it falls. A bank that does not come up is left out of the clear
       and the boot test and retired at boot.
     - ``pwr_reset`` (reset in each handshake state with late answers, a
       bank that never comes up, accesses in the first cycle after reset),
       ``tb_power``, ``tb_boot``, ``boot_reset``
   * - PG-4
     - An arming for an uncorrectable error did not wake a spare, so the bad
       bank stayed in service until the pace expired, and a spare woken
       because gating was turned off armed at once, breaking the pace.
     - minor
     - A suspect bank is armed without waiting for the pace, and its arming
       chooses and wakes the first-finished spare at once. A spare woken for
       another reason waits for the pace.
     - ``pwr_pg4_ue`` (uncorrectable error with both spares retained),
       ``pwr_pg4_off`` (gating turned off with both spares retained),
       ``tb_bank_map_pace``
   * - PG-5
     - A pace in cycles broke the 40-slot target at short slots: 34 paces of
       460,800 cycles are 184 slots of 200 us.
     - minor
     - The pace in force is the smaller of the register and the last
       complete slot of the lowest-numbered enabled channel, so 34 paces take
       about 34 slots at any slot length.
     - ``pwr_pg5_pace`` (register at its largest, scaled slots),
       ``pwr_pace_long`` (200 us slots), ``make rotation-period`` (gated
       runs at 200 us and 1 ms slots with the register at its largest)
   * - ZM-1
     - The two map stages delay every bank read by two cycles while the
       boundary stays put, so the events of the last two cycles of a slot
       read the old accumulate bank after the role table has made it a
       readout bank. With only its write port kept on the engine, those
       reads return undefined data: two events lost, a word overwritten or
       poisoned, a false uncorrectable alarm and an invalid packet at every
       loaded boundary.
     - serious
     - While a bank drains, the router keeps both of its ports on the
       accumulate engine, and the drain ends only after the engine's last
       read and last write tagged with that bank are done. The engine's
       drain delay covers the two map stages.
     - ``zoom_zm1`` (full-rate same-word bursts in the last cycles of every
       slot, with the reset map and with zoom on), ``accum``, the router
       checker (no engine but the owner's accumulate engine reaches a
       draining bank), the drain proof and the accumulate pipeline's Murphi
       model with the map stages
   * - ZM-2
     - A fine region that addressed the reference store by word index needs
       a new reference for every packet when the window moves every slot, at
       a moment software cannot see, and 16 channels would need about 39% of
       a 200-us slot in APB writes. Otherwise the fine bins come with the
       reference of another interval and no invalid flag.
     - serious
     - The reference store holds the coarse layout, and a fine bin's
       reference bin is the coarse reference bin that contains its start,
       taken from the job's map, with one or two reference reads per fine
       word.
     - ``zoom_zm2`` (closed loop moving the window every slot under random
       backpressure, every fine beat's reference bins checked by the model,
       longest reference read wait measured), ``readout``,
       ``model_selftest``
   * - ZM-3
     - With the window committed through the ordinary commit, a host that
       moves the window every slot also commits whatever half-written shadow
       values another agent has staged, such as a march program in the
       middle of an update, which fails every bank and retires the spares.
     - serious
     - The bin map is one per-channel register outside the commit mask that
       is in force from the channel's next boundary when written.
     - ``zoom_zm3`` (window writes every slot with a staged march program
       and length change that take effect only at their own commit),
       ``regs_bin_map`` (a map write commits nothing and leaves every shadow
       and ``COMMIT_PENDING`` as they were)
   * - ZM-4
     - A window start not aligned to the fine width makes fine bins straddle
       coarse edges, so coarse totals near the target cannot be rebuilt from
       the fine bins.
     - serious
     - The low f bits of the window start are stored as zero.
     - ``zoom_map`` (unaligned window starts at every f, checked against the
       model), ``model_selftest``, the map-stage proof
   * - WR-1
     - Without a code in the wrapper, a transparent segment takes whatever a
       word holds as its reference, so a decoder fault between segments, a
       coupling fault whose aggressor lies in another segment, and every
       retention fault with pauses skipped are missed: about 83% detection
       on a 1,024 x 64 wrapper against the 95% target, while the user's data
       is changed.
     - serious
     - Every word stores one check bit, the data parity XOR the address
       parity, written on every user write and checked on every user read
       (read error flag to the user, report to the block) and on the
       transparent engine's copy reads, which count a failure as a
       detection.
     - ``wrap_check_bit`` (a cross-segment coupling fault, a one-bit decoder
       fault and a retention fault found by the check bit, read check
       failures counted), the transparent campaign on a 1,024 x 64 wrapper
   * - WR-2
     - A reset of the wrapper cleared the contents-lost status after a march
       had wiped the buffer, returned a segment of test states with the
       status clear, and took a request still high from before the reset as
       a new grant, so test operations in flight were performed
       mid-element. An acknowledge dropped by the user gave inverted words
       with no flag until the block's release arrived.
     - serious
     - The status resets to set, the wrapper sets it itself whenever the
       array leaves the test port after a test write other than by a
       release with keep, and after its reset it ignores the request until
       it has seen it low.
     - ``wrap_reset`` (a wrapper reset in each handshake state and an
       acknowledge dropped in mid-segment, each followed by a user read in
       the next cycle), the handshake Murphi model (``make model``)
   * - WR-3
     - A segment that found a fault still released with keep, so a cell
       with a transition fault that could not take its restored value
       handed the user a wrong bit with no flag.
     - serious
     - The release keeps the contents only when the restore wrote every
       word, the signatures matched, no copy read failed its check and no
       protocol error occurred.
     - ``wrap_faults`` (a transition fault against the user's value leaves
       the contents-lost status set)
   * - WR-4
     - Acknowledges and read data still in the bus stages were taken as new
       events. An acknowledge arriving after a withdrawal started a test
       that the wrapper then dropped, and reads returning after a block
       reset or an aborted test raised protocol-error alarms with no fault
       anywhere.
     - serious
     - A 32-cycle drain window follows every fall of the request and every
       block reset, in which the wrapper's acknowledge and read data are
       discarded without error, and a new request waits for the end of the
       window with the acknowledge low. Error reports are never discarded.
     - ``wrap_drain`` (a withdrawal racing a late acknowledge with four
       stages each way, a block reset with reads in flight), the handshake
       Murphi model (``make model``)
   * - WR-5
     - "Owned" named both the request alone and the completed grant, so
       user writes between the request and the acknowledge could be dropped
       and reported.
     - minor
     - Owned means the block's request and the user's acknowledge are both
       high, and user accesses before that are performed.
     - ``wrap_user_early`` (user writes in the cycles between request and
       acknowledge, checked by the peak detector's copy)
   * - WR-6
     - With unequal stage counts on separately wired signals, the request's
       fall could overtake the last restore writes, and the descriptor
       could be sampled from stale read-data lines.
     - minor
     - The descriptor read and the release with its keep bit travel in band
       on the request and answer streams, and the block drops its request
       only after it sees the acknowledge fall after the release.
     - ``wrap_stages`` (unequal stage counts of 0 to 4 per signal group),
       the handshake Murphi model (``make model``)
