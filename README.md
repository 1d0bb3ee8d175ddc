# Pocosin-MBIST

Pocosin-MBIST is the safety memory subsystem for the histogram SRAM of a
16-channel lidar receiver. Every channel takes one photon timestamp per cycle
into an ECC-protected accumulate bank, finished histograms stream out over
AXI4-Stream with their reference bins, and two spare banks rotate through the
pool so that every bank is march-tested while the receiver runs. Single-bit
errors are corrected in line, uncorrectable words are poisoned and flag the
point as invalid, and every error reaches a logger, a dual-rail fault output
and an interrupt. The design is SystemVerilog for one clock of 425 MHz.

```
 evt_*_i ──► pcs_accum x16 ──┐                     ┌──► 34 banks
                 ▲   slot    │ bank ports           │    1,024 x 55
                 │           ▼                      │
            pcs_bank_map ─role─► pcs_bank_router ───┘
              │   │  ▲                ▲      ▲
          test│  job done             │      │
              ▼   ▼  │                │      │
        pcs_march  pcs_readout ───────┘      │
              │        │  └──► m_axis_* (128-bit AXI4-Stream)
              └────────┼─────────────────────┘
                       ▼
   APB ──► pcs_regs ──► pcs_ref_store (16,384 x 55, arbiter, address-folded ECC)
                  │
   every unit ──► pcs_err_log ──► fault_o (dual rail), irq_o
```

## Features

- 16 channels (4 for layout), one event per cycle per channel with no stall,
  same-word bursts counted exactly through a seven-deep forwarding window.
- 34 banks of 1,024 x 55 bits, four 12-bit saturating bins per word under a
  Hsiao (55,48) SECDED code, poisoning of uncorrectable words.
- Slot boundaries per channel, drain tracking, overrun with dropped slots,
  histogram lengths of 1,024, 2,048 and 4,096 bins committed per channel at
  its own boundary through shadow registers.
- Readout of every slot over AXI4-Stream with reference bins, word states,
  slot sequence and an invalid-point flag, and clear behind the read.
- Online bank rotation with two spares, oldest-test-first arming, exchange as
  soon as the armed bank is idle, retirement of failing banks and a no-spare
  alarm.
- Microcoded march engine: 16 elements of up to six operations, both orders,
  fast row or column, seven data backgrounds over all 55 bits, pauses,
  a fail log of 16 distinct words.
- Reference store of 16,384 words with the word address folded into the
  check bits, an arbiter with aging (no read waits more than 64 cycles), and
  read and write ordering on one word.
- Error logger: per-class counters with thresholds, a 32-entry fail-address
  FIFO, sticky alarms, dual-rail `fault_o` and `irq_o`.
- Transparent march of the live reference store, one 64-word segment at a
  time, with signature prediction and a MISR, a segment buffer that keeps
  every reader away from inverted data and keeps APB writes.
- Patrol scrubber with conditional write-back that loses every race to an
  APB write.
- Word repair from a 16-entry CAM, allocated from the march fail log, with a
  retest of the repaired bank.
- Fault injection on bank and reference reads and writes, from APB.

## Documents

- `doc/interface.rst`: ports, registers and behavior at the ports, the
  reference for verification.
- `doc/architecture.rst`: units, interfaces, latencies and budgets.
- `doc/ecc.rst`: the SECDED code and the address fold.
- `doc/design_review.rst`: review findings and the tests that cover them.
- `doc/verification.rst`: the testbench, the tests and what they measure.
- `model/README.rst`: the Murphi models of the bank handover and the
  accumulate pipeline.
- `dv/models/README.rst`: the behavioral memory model and its faults.
- `sw/pcs_regs.h`: the register map for software.
- `formal/README.rst`: the SymbiYosys proofs.
- `tools/README.rst`: which tool runs each step, with versions.

## Build and test

The test command is `make ci`, which CI runs through `.ci/run`. It runs lint,
every test of `dv/tests.list` under the simulator, the synthesis read of the
design, the mutants of the units listed in `dv/mutants/enabled.list` and the
formal proofs, and fails if any of them fails. It takes about 15 minutes on 8
cores. The tools and their versions are listed in
`tools/README.rst`.

| target | what it does |
|---|---|
| `make lint` | Verilator `--lint-only -Wall` and slang on the full size and the layout size, with the bound checkers; waivers and their reasons are in `lint/verilator.vlt` |
| `make test` | every test of `dv/tests.list` under the simulator, in parallel; `make test TESTS=a,b` runs a subset |
| `make test-verilator` | the same tests under Verilator |
| `make elab` | synthesis reads both sizes and must find no latch, combinational loop, undriven or multiply driven net, and no warning |
| `make synth` | synthesis and timing of the full size at 425 MHz (`synth-pcs_mbist.4` for the layout size, `synth-units` for each unit) |
| `make model` | the Murphi models (needs the Debian package `rumur`; outside CI) |
| `make formal` | SymbiYosys proofs of `formal/` |
| `make coverage` | line and branch coverage of the RTL under Verilator, 90% target (outside CI) |
| `make mutants` | every row of `dv/mutants/table.tsv` against its test |
| `make ci` | lint, test, elab, the enabled mutants and the formal proofs |

A test passes when the simulator exits with status 0 and its log holds
`PASS <name>`. Tests named in `dv/known_issues.list` still run and are
reported without failing the target.

## Measured results

| figure | target | measured | make target |
|---|---|---|---|
| events lost or miscounted with every channel at full rate, rotation running | none | none in 130 packets (16 channels) | `make test TESTS=full_rate` |
| accept cycles lost at boundaries and exchanges | none | 0 | `make test TESTS=full_rate` |
| default march program with clear, one bank | within 40 slots for all banks | 72,714 cycles (0.86 of a 200 us slot) | `make test TESTS=tb_march` |
| longest interval between two tests of one bank, 16 channels, test time 0.85 slot | 40 slots | 31.7 slots | `make test TESTS=tb_bank_map` |
| longest APB reference read wait under continuous readout | 64 cycles | 7 cycles | `make test TESTS=dr8_ref_wait` |
| longest read wait of any arbiter client, all clients saturating | 64 cycles | 33 cycles | `make test TESTS=ref_store` |
| alarm latency, uncorrectable bank word under a burst | 16 cycles | 6 cycles | `make test TESTS=dr5_poison` |
| alarm latency, march failure | 16 cycles | 5 cycles | `make test TESTS=rotation` |
| readout throughput, 1,024-word packet with `tready` high | one beat per cycle | 1,024 cycles | `make test TESTS=readout` |
| full-size synthesis at the slow corner | 425 MHz | 276,465 cells, 400 macros, +28 ps setup by the layout estimate, -301 ps with ideal clocks before buffering | `make synth` |
| transparent test, one segment | | at most 1,361 cycles | `make test TESTS=tb_tte` |
| alarm latency, transparent test signature mismatch | 16 cycles from the compare | 8 cycles from the last test read | `make test TESTS=tte` |
| mutants killed | 30 drawn, at most two waived | 28 killed, 2 equivalent and waived | `make mutants` |
| formal proofs (bank roles and exchange, forwarding window, arbiter bounds) | proved | three unbounded proofs pass | `make formal` |
| line and branch coverage of the RTL, unit tests only (the top-level build timed out) | 90% each | 99.3% lines, 98.5% branches | `make coverage` |

The detection rates of the default program (99%) and of the transparent test
(95%) are not measured yet.

## Known issues

| item | reason |
|---|---|
| fault campaigns of 2,000 faults | not built; the 99% and 95% detection targets are not measured |
| retention pauses of the default program | the default program has no pause elements; the memory model's retention times are not yet set from live hold times |
| `make pnr`, gate-level test, equivalence | not built; only synthesis with its layout estimate has run |
| `make coverage` fails as it stands and is not part of `make ci` | the Verilator build of the top-level testbench with coverage exceeds the target's 30-minute compile limit on a loaded machine, so the top-level tests do not run; the unit tests alone reach 99.3% of lines and 98.5% of branches |
| the top-level tests have not all been run under Verilator since the last design changes | `make test-verilator` needs the same long top-level build; the unit tests and the register tests pass under Verilator |
| fast-row order inside a transparent-test segment | the element format defines fast row over 1,024 words; the segment order (0, 32, 1, 33, ...) is the engine's reading |
| aliasing reference addresses in other segments are not checked by the transparent test | only addresses that differ in one to three bits are guaranteed to decode uncorrectable |
| scrub write-back dropped by a locked segment, and the transparent program latched between segments | covered in unit tests only, not at the top level |
| the repair CAM's data write path misses the clock by 301 ps with ideal clocks before buffering | the layout estimate passes with +28 ps; the 34-bank write select into the entry data is the path to pipeline || router ownership changes other than testing are enforced one cycle after the role table changes | the testing guard uses the live table, and the checker flags any request to a bank the engine does not own |
| the reference store's 64-cycle bound assumes writes to one word are not requested back to back for 32 cycles | the formal proof needs this assumption; a write always goes before a waiting read of its word, and no client writes one word that often, but the arbiter does not enforce it |
| synthesis slack is thin and no layout has run | synthesis optimizes for area; the paths are listed in `doc/architecture.rst` |
