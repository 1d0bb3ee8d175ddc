# Pocosin-MBIST

Pocosin-MBIST is the safety memory subsystem for the histogram SRAM of a
16-channel lidar receiver. Every channel takes one photon timestamp per cycle
into an ECC-protected accumulate bank, finished histograms stream out over
AXI4-Stream with their reference bins, and two spare banks rotate through the
pool so that every bank is march-tested while the receiver runs. Single-bit
errors are corrected in line, uncorrectable words are poisoned and flag the
point as invalid, and every error reaches a logger, a dual-rail fault output
and an interrupt. The design is SystemVerilog for one clock of 425 MHz.
This is version 1.0, which the version field of the `BUILD` register reads
as 0x10, with row repair from fuses, soft repair at boot, power gating of
idle spares with a retention handshake, coarse-fine zoom histograms with
variable bin widths, and the test of the peak detector's buffers through a
generic memory wrapper added after the release.

```
 evt_*_i ──► pcs_accum x16 ──┐                     ┌──► 34 banks
                 ▲   slot    │ bank ports           │    1,088 x 55
                 │           ▼                      │
            pcs_bank_map ─role─► pcs_bank_router ───┘
              │   │  ▲                ▲      ▲
          test│  job done             │      │
              ▼   ▼  │                │      │
   pcs_march x2  pcs_readout ─────┘      │
              │        │  └──► m_axis_* (128-bit AXI4-Stream)
              └────────┼─────────────────────┘
                       ▼
   APB ──► pcs_regs ──► pcs_ref_store (16,384 x 55, arbiter, address-folded ECC)
                  │
   every unit ──► pcs_err_log ──► fault_o (dual rail), irq_o
   fuse_*, boot_test_i ──► pcs_boot ──► row table, roles, boot_done_o
   bank_pwr_ack_i ──► pcs_power ◄─want─ pcs_bank_map ──► bank_pwr_req_o, bank_pwr_ret_o
   CH_BIN_MAP ──► pcs_bank_map ──map──► pcs_accum (two map stages), job ──► pcs_readout ──► tuser
   pcs_wrap_test (pcs_march, pcs_tte) ──mtb_*──► pcs_mem_wrapper x4 (peak detector's buffers, in the SoC)
```

## Features

- 16 channels (4 for layout), one event per cycle per channel with no stall,
  same-word bursts counted exactly through a seven-deep forwarding window.
- 34 banks of 1,024 x 55 bits, four 12-bit saturating bins per word under a
  Hsiao (55,48) SECDED code, poisoning of uncorrectable words. Each bank
  has two spare rows of 32 words (1,088 physical words).
- Row repair: a two-entry row table per bank in the router, loaded at boot
  from fuse records whose check bits fold in the fuse word address, so a
  stuck fuse line or an unpowered fuse block gives fuse errors; a fuse port
  with variable latency and a timeout.
- Power gating of idle spares: a four-phase request and acknowledge
  handshake per bank (`bank_pwr_req_o`, `bank_pwr_ret_o`,
  `bank_pwr_ack_i`) with a two-flop synchronizer, timeouts and detection of
  spurious acknowledges; a pace register that spaces the armings, held to
  the measured slot length; of two ready spares the one tested first is used
  first; spares that wait for the pace are retained and get a wake check of
  1,024 reads before they serve; retired banks are switched off; power
  errors retire spares or flag a bank in service as suspect, with their own
  logger class and alarm; a boot power phase that waits for every
  acknowledge to settle after a reset.
- Boot: a power phase, the clear of every physical word, the fuse load, an optional boot
  test of every bank on both march engines (strap `boot_test_i`) with the
  reset-value program, soft repair of failing rows into free spare rows or
  of failing words into the CAM, retirement, and role assignment from the
  banks that pass.
- Zoom histograms: a 15-bit event time (`evt_bin_i` with the three fine
  bits of `evt_fine_i`, 62.5 ps), and per channel and slot a bin map of
  coarse bins of 500 ps to 4 ns and a window of fine bins of 62.5 ps to
  500 ps after the coarse region, mapped in two pipeline stages at one
  event per cycle. The map register is in force from the channel's next
  boundary without a commit, every packet carries its slot's map in
  `m_axis_tuser`, and a fine bin's reference bin is the coarse reference
  bin that contains its start, read from the coarse reference layout with
  one or two reference reads per fine word.
- Memory wrapper test: a generic wrapper, `pcs_mem_wrapper` (64 to 4,096
  words of 8 to 64 bits), delivered with the block for the peak detector's
  buffers, with a check bit of data and address parity on every word, a
  read error flag, a three-party ownership handshake with the user and a
  contents-lost status; a memory test bus (`mtb_*`) to up to eight
  wrappers, with an in-band descriptor read and release, a drain window,
  grant timeouts, deadlines and six protocol errors; the wrapper test
  controller `pcs_wrap_test` runs the march program or one 64-word
  transparent segment per grant on one wrapper at a time with its own
  instances of the march and transparent test engines.
- Slot boundaries per channel, drain tracking, overrun with dropped slots,
  histogram lengths of 1,024, 2,048 and 4,096 bins committed per channel at
  its own boundary through shadow registers.
- Readout of every slot over AXI4-Stream with reference bins, word states,
  slot sequence and an invalid-point flag, and clear behind the read.
- Online bank rotation with two spares under test at once on two march
  engines, arming of the oldest bank in service, exchange as soon as the
  armed bank is an idle readout bank, retirement of failing banks and a
  no-spare alarm.
- Microcoded march engine: 16 elements of up to six operations, both orders,
  fast row or column, seven data backgrounds over all 55 bits, pauses that
  run once, a fail log of 16 distinct words. The default program is March C-
  over all backgrounds with a 100 us retention pause after each solid data
  state.
- Reference store of 16,384 words with the word address folded into the
  check bits, an arbiter with aging (no read waits more than 64 cycles, also
  against a word written in every cycle), and read and write ordering on one
  word.
- Error logger: per-class counters with thresholds, a 32-entry fail-address
  FIFO, sticky alarms, dual-rail `fault_o` and `irq_o`.
- Transparent march of the live reference store, one 64-word segment at a
  time, over the content and a second data background, with a retention
  pause, signature prediction and a MISR, a segment buffer that keeps every
  reader away from inverted data and keeps APB writes.
- Patrol scrubber with conditional write-back that loses every race to an
  APB write.
- Word repair from a 16-entry CAM, allocated from the march fail logs in the
  order the tests end, with a retest of the repaired bank on its own engine.
- Fault injection on bank and reference reads and writes, from APB.

## Documents

- `doc/interface.rst`: ports, registers and behavior at the ports, the
  reference for verification.
- `doc/architecture.rst`: units, interfaces, latencies, budgets, timing and
  physical design.
- `doc/ecc.rst`: the SECDED code and the address fold.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: the testbench, the tests, the fault campaigns and
  what they measure.
- `model/README.rst`: the Murphi models of the bank handover, the wrapper's
  three-party handshake and the
  accumulate pipeline.
- `dv/models/README.rst`: the behavioral memory model and its faults.
- `sw/pcs_regs.h`: the register map for software.
- `formal/README.rst`: the SymbiYosys proofs.
- `tools/README.rst`: which tool runs each step, with versions, and the
  layout build.

## Build and test

The test command is `make ci`, which CI runs through `.ci/run`. It runs lint,
every test of `dv/tests.list` under the simulator, the synthesis read of the
design, line and branch coverage under Verilator, every row of the mutant
table against its test or its equivalence proof, the formal proofs and a fixed
subset of each fault campaign, and fails if any of them fails. `.ci/run` installs the
Debian packages it needs (rumur among them) before it starts. Coverage
runs beside the other steps, which take half the jobs until coverage ends
and every job after it; the formal proofs and the mutant table's
equivalence proofs start before the short runs. Each simulator run of
the tests, mutants and campaigns is held to one CPU, because the simulator's
helper threads doubled its CPU time for a tenth less wall time (on an idle
machine, `make test TESTS=pwr_reset JOBS=1` took 46.6 CPU-seconds in 21.5 s
without the hold and 24.3 CPU-seconds in 24.4 s with it).

The last runs were of `.ci/run` from fresh clones of main with the present
RTL, tests and scripts, with an empty HOME, timed by `time` around the
script, one after the other on an idle 8-core machine. The first used every core and started without rumur, which
it installed. The second was confined to two cores (`taskset -c 0,1`). Both
passed every step: 142 tests, 98.6% of lines and 99.0% of branches with every
cover point hit, 96 mutant rows (88 killed, 8 proved equivalent), the 16
formal runs and the four campaign subsets.

| machine | wall time | CPU time, user and system |
|---|---|---|
| eight cores | 17 minutes (1,040 s) | 120 CPU-minutes |
| two cores (`taskset -c 0,1`) | 61 minutes (3,642 s) | 121 CPU-minutes |

`.ci/run` takes the tools below from PATH and the flow scripts from
`FLOW_HOME`, which must name the OpenROAD flow scripts' `flow` folder, whose
ASAP7 libraries the mutant table's equivalence proofs read
(`tools/equiv.sh --libs` lists them). `make tools-check` runs first and names
everything that is missing, and `.ci/run` stops there before any step.

| needed | used by |
|---|---|
| `verilator`, `verilator_coverage`, `perl`, `g++`, `make` | lint, coverage |
| `slang` | lint |
| `sby`, `yosys`, `yosys-abc`, `yosys-smtbmc`, `bitwuzla`, `timeout` | formal |
| `eqy`, and `FLOW_HOME` with the ASAP7 libraries | mutant equivalence proofs |
| the simulator, synthesis, router and equivalence tools (`tools/README.rst`) | test, elab, mutants, campaigns, versions |
| `python3` 3.9 or later, `taskset`, `cmp`, `realpath`, `sed`, `grep` | every runner |
| `verible-verilog-format` | lint |
| `rumur` | versions |
| Debian packages make, gcc, g++, python3, coreutils, util-linux and rumur | installed by `.ci/run` where their commands are missing |

The tools and their versions are listed in `tools/README.rst`.

| target | what it does |
|---|---|
| `make lint` | Verilator `--lint-only -Wall` and slang on the full size and the layout size, with the bound checkers and the waivers of `lint/verilator.vlt`, which give their reasons; every file under `rtl/` formatted with the options of `lint/verible_format.flags`, failing and naming the file when the output differs, when the formatter fails or when it is missing |
| `make test` | every test of `dv/tests.list` under the simulator, in parallel (`make test TESTS=a,b` runs a subset) |
| `make test-verilator` | the same tests under Verilator, one build per testbench and size shared by its tests |
| `make elab` | synthesis reads both sizes and must find no latch, combinational loop, undriven or multiply driven net, and no warning |
| `make coverage` | line and branch coverage of the RTL under Verilator over every test of the list, 90% target, with the cover points of the test plan |
| `make mutants` | every row of `dv/mutants/table.tsv` against its test, or against the design by its equivalence proof (`IDS=m001,m002` runs the named rows) |
| `make formal` | SymbiYosys proofs of `formal/` |
| `make campaign-march` | the 2,000-fault campaign of the default march program (`campaign-march-ci`: 40 faults, in CI) |
| `make campaign-tte` | the 2,000-fault campaign of the transparent test (`campaign-tte-ci`: 12 faults, two of each class, in CI) |
| `make rotation-period` | the rotation period on the real bank map, march engines, power controller, router and 34 banks at two slot lengths, with two spares and with one left after a retirement, and with gated spares at 200 us and 1 ms slots, outside CI (`make -j6 rotation-period` runs the six at once) |
| `make model` | the Murphi models (outside CI) |
| `make synth` | synthesis and timing of the full size at 425 MHz (`synth-pcs_mbist.4` for the layout size, `synth-units` for each unit) |
| `make pnr` | synthesis, place and route, equivalence and the layout report at four channels and two spares (outside CI) |
| `make gate-smoke`, `make gate-reset` | the `smoke` test on the synthesized layout-size netlist, and its reset from X (outside CI) |
| `make ci` | lint, test, elab, coverage, the mutant table, the formal proofs and the campaign subsets |

A test passes when the simulator exits with status 0 and its log holds
`PASS <name>`. Tests named in `dv/known_issues.list` still run and are
reported without failing the target.

## Measured results

Figures of the simulator come from the tests' own summary lines, and each
names the make target that printed it.

| figure | target | measured | result | make target |
|---|---|---|---|---|
| events lost or miscounted, 16 channels at one event per cycle with same-word bursts, rotation, scrubber at its shortest interval, transparent test, APB reference traffic and backpressure | none | 0 of 16,373,656 accepted events in 635 packets over 1,000,000 cycles | met | `make test TESTS=stress` |
| accept cycles lost at boundaries and exchanges, same run | none | 0, with 12 exchanges | met | `make test TESTS=stress` |
| longest APB reference read wait, same run | 64 cycles | 9 cycles | met | `make test TESTS=stress` |
| reference bins wrong or in a transparent test state in any packet, same run | none | 0 of 325,120 beats (291 beats read a word that the memory held in its inverse state) | met | `make test TESTS=stress` |
| reference store against the model after the run | every word equal | 16,384 of 16,384 | met | `make test TESTS=stress` |
| events lost or miscounted, 16 channels at one event per cycle, 8 of them zoomed with same-word bursts in the fine region and the window moved every slot by a host, with rotation, scrubber at its shortest interval, transparent test, APB reference traffic, backpressure and gated spares | none | 0 of 5,950,121 accepted events (2,448,262 of them in fine regions) in 237 packets over 200,000 cycles of traffic | met | `make test TESTS=zoom_stress` |
| accept cycles lost at boundaries and exchanges, same run | none | 0, with 8 exchanges and 11 gatings | met | `make test TESTS=zoom_stress` |
| longest APB reference read wait, same run | 64 cycles | 8 cycles; the readout waited at most 3 cycles inside a packet with `tready` high | met | `make test TESTS=zoom_stress` |
| reference bins of fine beats wrong, same run | none | 0 of 22,656 fine beats (2,832 with two reference reads) | met | `make test TESTS=zoom_stress` |
| zoomed 4,096-bin packet (k 1, f 3, window at 4,104) with `tready` high, first to last beat | one beat per cycle where one reference read suffices | 1,280 cycles for 1,024 beats, 256 of which need two reference reads | met | `make test TESTS=zoom_packet_time` |
| reference reads of one slot, 16 channels at 4,096 bins with that map | | 20,480 (1,280 per channel, against 1,024 without a map; a fine word needs at most two) | | `make test TESTS=zoom_packet_time_16` |
| longest reference read waits with the window moved every slot under random backpressure | 64 cycles | APB 8 cycles, readout 2 cycles inside a packet with `tready` high | met | `make test TESTS=zoom_zm2` |
| events lost or miscounted, full rate with rotation only | none | none in 240 packets (16 channels) | met | `make test TESTS=full_rate` |
| default march program with clear, one bank | | 157,714 cycles (1.86 slots of 200 us), two 42,500-cycle pauses included |  | `make test TESTS=tb_march` |
| boot test of one bank, reset-value program without pauses, with clear | | 77,258 cycles over 34 rows, 72,714 over 32 rows (retest) |  | `make test TESTS=tb_march` |
| boot time at full size with the boot test, 34 banks without faults | | 1,315,893 cycles (3.10 ms at 425 MHz), the 1,024-cycle power phase included; the architecture plan estimates 2.9 ms |  | `make boot-time` |
| boot time at four channels with the boot test | | 388,529 cycles with three banks retired, 460,174 with one retest |  | `make test TESTS=boot_retire_many,boot_soft_row` |
| longest interval between two completed tests of one bank, real bank map, two march engines, power controller, router and 34 banks, default program, gating off | 40 slots | 34.81 slots at 200 us slots, 18.74 slots at 400 us slots; the six runs of this target were repeated on the RTL with zoom histograms and gave the same figures | met | `make rotation-period` |
| the same with one spare left, counted from the retirement of bank 33 at its first test (17 stuck words) | 40 slots | 67.06 slots at 200 us slots (missed), 33.87 slots at 400 us slots | missed at 200 us, met at 400 us | `make rotation-period` |
| the same with spares gated and the pace register at its largest (65,535), which the slot measure holds to one slot | 40 slots | 36.81 slots at 200 us slots (spares off or retained 3.8% of their spare time, because the pace of one slot is shorter than a test); 36.00 slots at 1 ms slots, spares off or retained 77.2% of their spare time (54.3% to 81.3% by bank) | met | `make rotation-period` |
| the same on the bank map bench, 0.85-slot tests | 40 slots | 34.82 slots | met | `make test TESTS=tb_bank_map` |
| longest interval between two completed tests of one bank at the top level, 16 channels with events in about 8% of cycles and all four wrappers under test with their pauses (modes swapped halfway), default program, gating off | 40 slots | 34.86 slots at 200 us slots, 18.76 at 400 us (the same to 0.01 slot under Verilator); with every wrapper off the same to within 47 cycles, and 34.81 and 18.74 without the buffer fill at boot, as on the rotation bench | met | `make rotation-period-wrap`, `make rotation-period-wrap-control` |
| wrapper test progress, same runs | no `WRAP_DONE` count still for 1,000,000 cycles, no failure | 15 to 17 tests or segments per wrapper, longest wait 628,680 cycles, no failure, grant timeout or protocol error | met | `make rotation-period-wrap` |
| events lost or miscounted, same runs | none | 0 of 7,461,777 accepted events (200 us slots) and 0 of 7,762,322 (400 us) | met | `make rotation-period-wrap` |
| detection of the default program, 2,000 single faults | 99% | 100% (2,000 of 2,000), no miss, on the RTL of this release with the wake check | met | `make campaign-march` |
| detection of the transparent test, 2,000 single faults | 95% | 99.5% (1,990 of 2,000) on the RTL of this release, every miss printed (the ten of the known issues below), every reader and store check passed, no read of test data without an uncorrectable flag; 38 two-cell decoder faults counted as combined reads | met | `make campaign-tte` |
| longest APB reference read wait under continuous readout | 64 cycles | 7 cycles | met | `make test TESTS=dr8_ref_wait` |
| longest read wait of any arbiter client, all clients saturating | 64 cycles | 33 cycles | met | `make test TESTS=ref_store` |
| longest read wait of a word written in every cycle by every writer | 64 cycles | 32 cycles | met | `make test TESTS=ref_store` |
| alarm latency, uncorrectable bank word under a burst | 16 cycles | 6 cycles | met | `make test TESTS=dr5_poison` |
| alarm latency, march failure | 16 cycles | 5 cycles | met | `make test TESTS=rotation` |
| alarm latency, transparent test signature mismatch | 16 cycles from the compare | 8 cycles from the last test read | met | `make test TESTS=tte` |
| alarm latency, power timeout and synchronized acknowledge change (rise in service, fall in retention, two banks in one cycle) | 16 cycles | 3 cycles in each of 8 measurements | met | `make test TESTS=pwr_timeout,pwr_no_ack,pwr_pg2_rise,pwr_pg2_fall,pwr_alarm` |
| alarm latency of boot-time causes, measured at `irq_o` with only the cause's alarm enabled, because `fault_o` shows the fault code until boot ends, plus the offset of `fault_o` to `irq_o` measured after boot (-1 cycle); a retirement at boot is timed from the cycle after the bank's last retest access | 16 cycles | fuse check failure 4 cycles, fuse timeout 3, boot-test compare failure 5, retirement at boot 12 | met | `make test TESTS=boot_alarm` |
| wake check of one bank | | 1,033 cycles from start to end (1,024 reads) |  | `make test TESTS=tb_march` |
| events lost or miscounted with spares gated at a pace of 8,192 cycles, 16 channels, stress traffic | none | 0 in 352 packets over 400,000 cycles, 31 gatings | met | `make test TESTS=pwr_stress` |
| readout throughput, 1,024-word packet with `tready` high | one beat per cycle | 1,024 cycles | met | `make test TESTS=readout` |
| transparent test, one segment with the default program | | 45,297 cycles locked, 42,500 of them the pause (a sweep of 256 segments takes about 11.6 million cycles) |  | `make test TESTS=tb_tte` |
| full-size synthesis at the slow corner, with the wrapper test controller and the bus logic of four wrappers | 425 MHz, at least 100 ps setup slack with ideal clocks, below which `make synth` fails | 370,348 cells (65,674 registers), 836 macros, +155.2 ps setup with ideal clocks (the wrapper test controller's response tracker, from its current wrapper), +155 ps by the layout estimate, +1.7 ps hold at the fast corner before hold repair | met | `make synth` |
| layout-size synthesis at the slow corner | 425 MHz | 165,734 cells (36,152 registers), 236 macros, +53 ps by the estimate of the layout's synthesis step; +188.2 ps with ideal clocks and +206 ps by the estimate in the synthesis of the layout size | met | `make pnr`, `make synth-pcs_mbist.4` |
| layout at four channels, two spares and four wrappers' bus logic | every net routed, no router DRC violation, no negative slack at WC and BC | 0 router DRC violations, 0 unrouted nets, setup +523.8 and +1,253.5 ps, hold +39.7 and +12.3 ps at WC and BC on parasitics extracted from the routed layout; 235,929 cells and 236 macros at 32.2% of the core | met | `make pnr` |
| equivalence of the routed netlist with the RTL | proved | proved in 62 s from the two-cycle reset (`rst_ni` low for two cycles, which the checker marks as a key that narrows the claim), with the 236 macros compared at their pins; on the first connection of the wrapper test controller two attempts gave no answer (1,458 s and 2,318 s) | met, from the reset | `make pnr` |
| synthesized layout-size netlist | passes `smoke`, control outputs known after reset from X (the bus request and ownership outputs among them) | both pass on the netlist of the same run (8 s and 3 s) | met | `make gate-smoke`, `make gate-reset` |
| one 1,024 x 64 memory wrapper, synthesis at the slow corner | 425 MHz | 1,380 cells (231 registers), 32 macros, 7,534.8 um2, +476 ps setup with ideal clocks, +128 ps by the layout estimate on the read check path to `rd_error_o`, +2.1 ps hold at the fast corner | met | `make synth` |
| the same wrapper laid out from its own config and SDC | every net routed, no router DRC violation, no negative slack at WC and BC, routed netlist equal to the RTL | 0 router DRC violations, 0 unrouted nets, setup +273.7 and +1,019.2 ps, hold +69.3 and +25.4 ps at WC and BC, 7,709 cells at 31.8% of the core, equivalence proved | met | `make pnr` |
| mutants | 30 drawn, a survivor killed by a new test or proved equivalent, at most two waived; later draws add rows | 96 rows: 88 killed by their tests, 8 proved equivalent (m006, m020, m055, m077, m083 and m089 by the equivalence checker, m069 and m088 by eqy), none waived, none listed as a known issue | met | `make mutants` |
| formal proofs (bank roles, two-engine exclusivity and exchange, forwarding window and drain of both bank ports with the map stages, the map stages against the bin map definition at full width, arbiter bound without assumptions, power handshake rules, no access to a bank that is neither on nor in service, a draining bank's ports on its owner's accumulate engine, no wrapper test operation unless owned and no functional access while owned, one wrapper requested at a time and none in its drain window) | proved | eight unbounded proofs pass, each with its cover run | met | `make formal` |
| Murphi models of the bank handover and the accumulate pipeline with its map stages | no error; the naive exchange rule and the write-only drain rule fail | no error in 49,450 and 5,981,217 states; both old rules give their counterexamples | met | `make model` |
| Murphi model of the wrapper's three-party handshake with withdrawal, a late acknowledge, unequal stages, the drain window and a reset of either side | no error; the rule without the drain window and without the wait for a low request after reset fail | no error in 918,120 states with liveness; both old rules give their counterexamples | met | `make model` |
| one march of the default program on a wrapper, engine start to done, with the final clear | | 1,024 x 64: 72,713 cycles with the pauses skipped, 157,729 with them; 256 x 32: 18,192 and 103,185; 4,096 x 16: 290,841 and 375,828; 64 x 48: 4,554 and 89,564 | | `make test TESTS=tb_march_wrap` |
| one transparent segment of the default program on a wrapper, start to done | | 2,700 cycles with the pause skipped, 45,200 with it, on each of the four geometries; a 16-cycle round trip adds 32 | | `make test TESTS=tb_tte_wrapper` |
| longest ownership of one grant at the top level, short march program with the pauses skipped | | 13,345 cycles (1,024 x 64), 3,386 (256 x 32), 53,309 (4,096 x 16), 882 (64 x 48); with the default program a grant lasts one test of the row above plus the descriptor and release | | `make test TESTS=wrap_march` |
| alarm latency of wrapper errors at `fault_o` | 16 cycles | march failure 7 cycles from the first failing answer at the pins, signature 6, copy read check 4, read check 5, protocol errors 4 to 5 | met | `make test TESTS=wrap_faults,wrap_check_bit,wrap_protocol` |
| events lost or miscounted, 4 channels at the stress traffic with rotation, scrubbing, the reference sweep and all four wrappers under test | none | none over 350,000 cycles, and every user read of the four buffers equal to the user's copy | met | `make test TESTS=wrap_stress` |
| detection of the default march program on a 1,024 x 64 wrapper through the bus, 2,000 single faults | 99% | 100% (2,000 of 2,000), 64 of 64 row faults, reports equal to the C model | met | `make campaign-march-wrap` |
| detection of the transparent test on a 1,024 x 64 wrapper through the bus, 2,000 single faults | 95% | 97.05% (1,941 of 2,000) with the program's pause, every miss printed, 64 of 64 row faults, every verdict equal to the C model's; 88.90% (1,778) with the pauses skipped (`make campaign-tte-wrap-nopause`) | met | `make campaign-tte-wrap` |
| both wrapper campaigns above with no bus stages and with four on every group | 99% and 95% | march 100% (2,000 of 2,000) at both, failing words equal for every fault at the three stage sets; transparent 97.05% (1,941 of 2,000) at both, the same verdict on every fault | met | `make campaign-march-wrap-stages`, `make campaign-tte-wrap-stages` |
| lint of the full size, the layout size and the memory wrapper, with the bound checkers | no warning, every waiver with its reason | no warning from Verilator `-Wall` or slang at any of the three builds, 81 files under `rtl/` formatted | met | `make lint` |
| line and branch coverage of the RTL, every test of the list | 90% each | 99.5% lines, 99.3% branches, every cover point of the test plan hit | met | `make coverage` |

## Known issues

| item | reason |
|---|---|
| the 40-slot rotation target with one spare left | measured 67.06 slots at 200 us slots (33.87 at 400 us). With one spare, tests run one at a time, and 33 tests of 157,716 cycles take 61.2 slots of 200 us before any exchange waits, so only a shorter program could meet the target, and shorter retention pauses would miss retention faults |
| ten transparent-test campaign misses | eight intra-word coupling faults between neighbouring check bits and a retention fault in check bit 49, left masked because the even-weight patterns keep bit 54 equal to bit 53 in background 1 and leave one check bit uninverted in each inverse, and a retention fault in segment 0 that leaks the content's own value after the copy read; the 95% target is met (99.5%) |
| reads through a two-cell decoder fault | a decoder fault that reads two cells at once returns their AND or OR, which the code does not always flag, whether one of the cells holds a transparent test state or live data, so such a read can return wrong data as clean or corrected; the specification states this limit, and the last `make campaign-tte` saw it in 38 of its 333 decoder faults. A read that reaches one cell through a one-bit address difference decodes uncorrectable, also in a test state (`secded`, `tte_read_through`, and the transparent campaign, which fails on any unflagged read of test data) |
| the routed block is proved equal to the RTL only from its two-cycle reset | the check names `rst_ni` low for two cycles, as the interface specification asks, so it says nothing of a netlist started without that reset; the wrapper alone is proved from any power-up |
| the top-level rotation period run is narrow | one seed per slot length, two spares, no faults, gating, resets or repair, the reference store's transparent test and the scrubber off (their reset settings), no bus stages, a user that always grants within 60 cycles, and traffic in about 8% of cycles; wrappers 0 and 2 complete no transparent sweep in the run |
| transparent wrapper test pattern gaps | with the program's pause, two intra-word idempotent couplings are missed (data bit 62 to 63 and 63 to the check bit, 2 of 2,000 in `make campaign-tte-wrap`), because the inverse of background 1 leaves bit Width - 1 uninverted; with the march backgrounds and an inverse of background 0 that inverts every bit for the pause, some neighbouring pair always lacks one value combination, whichever bit is kept; with an odd width the check bit keeps its content through the pause; faults whose victim lies in a segment already swept wait for the next sweep or the user's read check |
| the transparent patterns of a wrapper of odd width are checked only in the C model's selftest | every wrapper of the testbench and the campaigns has an even width, so the stored bit count is odd there; row faults are not modelled, so the campaign compares only the single faults' verdicts with the model |
| the wrapper campaigns run only under the simulator | the memory is filled by backdoor writes; the full campaigns run with no bus stages, with four on every group (`make campaign-march-wrap-stages`, `make campaign-tte-wrap-stages`, outside CI) and with the unequal set 2, 1, 3, 2 and 1; other unequal sets are run only by the top-level tests, and CI runs the subsets at the unequal set alone |
| reads of a wrapper through a two-cell decoder fault | the check bit is one parity bit, so a read that returns the AND or OR of two words can pass it; in 9 of the 2,000 faults of `make campaign-tte-wrap` a word is read wrong without the read error flag at the next functional read |
| wrapper 3 of the testbench (64 x 48) is held in flops | the memory model's faults reach wrappers 0 to 2 only, because arrays of 4,096 bits or less stay in flops |
| hold before hold repair at full size | +1.7 ps at the fast corner with ideal clocks, so close to zero that it rests on the layout's hold repair, which the layout at four channels does (+39.7 and +12.3 ps at WC and BC); the full size is not laid out |
| the campaigns run only under the simulator | they are not built under Verilator, so they add no coverage |
| fast-row order inside a transparent-test segment | the element format defines fast row over 1,024 words; the segment order (0, 32, 1, 33, ...) is the engine's reading |
| aliasing reference addresses in other segments are not checked by the transparent test | only addresses that differ in one to three bits are guaranteed to decode uncorrectable |
| router ownership changes other than testing are enforced one cycle after the role table changes | the testing guard uses the live table, and the checker flags any request to a bank the engine does not own |
| Verilator's gate optimization is off for the top-level testbench | it cut the build from over 30 minutes to about 6, and Verilator warns that it may cause ordering problems; `pwr_pg4_off` and `pwr_live_toggle`, which once failed under Verilator only, were traced to the tests' own register sampling, which missed an arming and a choice that lasted one cycle, not to ordering, and both now pass under both simulators (see the verification document) |
| mutant m069 is proved by eqy, not by the flow's equivalence checker | the checker gave no answer on it in eight attempts, on the whole top at one channel (1,800 s) and on the top at one, two and four channels with up to 14 units kept as black boxes (up to 1,688 s), though it proves the same pattern on a small design in under a second; eqy proves it on the router and register block as the top connects them, at one channel and two spares |
| a bank in testing with a power error waits for the next test start to be retired | while rotation is off no test starts, so such a bank stays in testing until rotation is on again; the specification states it |
| the duplicated, compared rotation controller is not built | it is later work of the requirements and comes after the memory wrapper test, so the block has one rotation controller and no second copy checks its decisions |
