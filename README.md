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
   pcs_march x2  pcs_readout ─────┘      │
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
- `model/README.rst`: the Murphi models of the bank handover and the
  accumulate pipeline.
- `dv/models/README.rst`: the behavioral memory model and its faults.
- `sw/pcs_regs.h`: the register map for software.
- `formal/README.rst`: the SymbiYosys proofs.
- `tools/README.rst`: which tool runs each step, with versions, and the
  layout build.

## Build and test

The test command is `make ci`, which CI runs through `.ci/run`. It runs lint,
every test of `dv/tests.list` under the simulator, the synthesis read of the
design, line and branch coverage under Verilator, the mutants of the units
listed in `dv/mutants/enabled.list`, the formal proofs and a fixed subset of
each fault campaign, and fails if any of them fails. `.ci/run` installs the
Debian packages it needs (rumur among them) before it starts. The tools and
their versions are listed in `tools/README.rst`.

| target | what it does |
|---|---|
| `make lint` | Verilator `--lint-only -Wall` and slang on the full size and the layout size, with the bound checkers; waivers and their reasons are in `lint/verilator.vlt` |
| `make test` | every test of `dv/tests.list` under the simulator, in parallel; `make test TESTS=a,b` runs a subset |
| `make test-verilator` | the same tests under Verilator, one build per testbench and size shared by its tests |
| `make elab` | synthesis reads both sizes and must find no latch, combinational loop, undriven or multiply driven net, and no warning |
| `make coverage` | line and branch coverage of the RTL under Verilator over every test of the list, 90% target, with the cover points of the test plan |
| `make mutants` | every row of `dv/mutants/table.tsv` against its test (`mutants-enabled` for the units in CI) |
| `make formal` | SymbiYosys proofs of `formal/` |
| `make campaign-march` | the 2,000-fault campaign of the default march program (`campaign-march-ci`: 40 faults, in CI) |
| `make campaign-tte` | the 2,000-fault campaign of the transparent test (`campaign-tte-ci`: 40 faults, in CI) |
| `make rotation-period` | the rotation period on the real bank map, march engines, router and 34 banks at two slot lengths (outside CI) |
| `make model` | the Murphi models (outside CI) |
| `make synth` | synthesis and timing of the full size at 425 MHz (`synth-pcs_mbist.4` for the layout size, `synth-units` for each unit) |
| `make pnr` | synthesis, place and route, equivalence and the layout report at four channels and two spares (outside CI) |
| `make gate-smoke`, `make gate-reset` | the `smoke` test on the synthesized layout-size netlist, and its reset from X (outside CI) |
| `make ci` | lint, test, elab, coverage, the enabled mutants, the formal proofs and the campaign subsets |

A test passes when the simulator exits with status 0 and its log holds
`PASS <name>`. Tests named in `dv/known_issues.list` still run and are
reported without failing the target.

@@RESULTS@@
