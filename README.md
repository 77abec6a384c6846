# Herder-DOA

Herder-DOA is a super-resolution angle-of-arrival engine for 77 GHz imaging
radar. It sits after the range-Doppler CFAR stage, fetches each detection's
virtual-array snapshots over AXI4, estimates up to four angles by projection
and parallel matching pursuit, and writes a 64-byte angle record. Every object
that it reads or writes carries a data ID, a sequence counter and a CRC-32.

```
            APB4                      alive x4        fault pair, irq x2, own alive
              |                          |                      ^
        +-----v------+            +------v-----+         +------+------+
        |  hd_jobs   |<---------->|  hd_alive  |-------->|  hd_safety  |
        | registers  |            +------------+         +-------------+
        | rings x4   |  tokens                                  ^ faults from every unit
        | admission  |-------+
        | records    |       |
        +--^------+--+       v
   verdicts|      |    +-----------+   +---------+   +--------+   +----------+   +---------+
           |      |    |  hd_cond  |-->| hd_cov  |-->| hd_qr  |-->| hd_match |-->| hd_peak |--> results
           |      |    | calibrate |   | R, FB,  |   | CORDIC |   | 64 cMAC  |   | top-K,  |   to hd_jobs
           |      |    | normalize |   | basis   |   | Givens |   | |Q^H a|^2|   | interp. |
           |      |    +-----^-----+   +---------+   +--------+   +----^-----+   +---------+
           |      | commands |  committed slots                        | bank words
        +--+------v----+     |                                   +-----+-----+
        |    hd_e2e    |-----+  staging slots                    |   hd_cb   |
        | CRC, counter |-------------------------------------->  |  banks    |
        | ID, length   |        codebook loads                   +-----------+
        +--^-------+---+
           | R     | records
        +--+-------v---+
        |    hd_axi    |<====> AXI4 manager, 40-bit address
        +--------------+
```

## Features

- Two builds from one configuration struct: large (N up to 16, Kb up to 8,
  4 angles, 4 banks of 256 codewords, 256-bit AXI, 64 complex MACs) and small
  (N up to 8, Kb up to 4, 3 angles, 2 banks of 128 codewords, 128-bit AXI,
  16 complex MACs).
- Four descriptor rings with priority and round-robin, descriptor prefetch,
  validation, an admission credit and completion rings advanced in order over
  acknowledged records, with write retry.
- End-to-end checks of every inbound object at full bus width: CRC-32 (IEEE
  802.3), data ID, length, and a per-stream counter window with a skip count
  and a forward-jump rule, so a failed object never locks a stream.
- Estimator: per-channel calibration, block-floating-point normalization,
  spatial smoothing, Hermitian covariance with forward-backward averaging, a
  folded complex Givens QR array of 20-bit CORDIC cells, a MAC array scoring
  every codeword of a bank by its squared projected norm, and a peak search
  with plateau, threshold, top-K and quadratic interpolation rules.
- Codebook banks that load only from objects that pass every check and are
  never reloaded under a job that uses them.
- Safety unit with per-source enables, classes and sticky status, a dual-rail
  fault pair, safe state, stage watchdogs, alive monitoring of four sources
  and the engine's own alive counter.

The specification is `doc/interface.rst`, the contracts between units are in
`doc/microarchitecture.rst`, and the design review is `doc/design_review.rst`.
Software includes `sw/hd_doa_regs.h`.

## Building and testing

```
make lint       # Verilator -Wall and slang on both builds
make elab       # design check of both builds: no latch, loop, undriven or multiply driven net
make formal     # SymbiYosys proofs of slot, bank, CRC and record-order rules (small build)
make mutants    # the planted-fault table, each fault applied to a copy and run against its test
make test       # unit and top-level tests, closing with "N passed, N failed"
make coverage   # line and branch coverage of the RTL over the small build's tests (not in CI)
make model      # Rumur models of the read path and the checker pipeline (not in CI)
make synth      # synthesis of both builds at 450 MHz (not in CI)
```

CI runs `bash .ci/run`, which installs NumPy and SciPy when they are missing
and runs `make ci` (lint, elab, formal, mutants and test). The tools used for
each step and their versions are listed in `tools/README.rst`.

## Measured results

Figures from seed 1 on this repository, each with the make target that
measured it. Tests are run in Verilator. The targets are those of the
requirements.

| Figure | Target | Small build | Large build | Make target |
|---|---|---|---|---|
| Cycles per record, 2,000 jobs, reads of 100 to 400 cycles, write back-pressure | 256 small, 512 large | 256.000 | 512.000 | `make test` (`throughput`) |
| Worst latency, last snapshot beat to last record beat (cycles) | 3,000 (large) | 1,306 | 2,653 | `make test` (`throughput`) |
| Qualifying scenes with the model's peak indices, 2,000 scenes | 99% | 93.0% (missed) | 89.3% (missed) | `make test` (`accuracy`) |
| Matched offsets within 0.05 grid step | all | 93.7% (missed) | 95.4% (missed) | `make test` (`accuracy`) |
| Cycles from the offending beat to the fault pair, worst of 17 injected faults | 32 | 10 | 10 | `make test` (`e2e`, `slverr`, `classes`) |
| QR initiation interval (cycles per basis) | 256 small, 512 large | 192 | 384 | `make test` (`unit-qr`) |
| Line and branch coverage of the RTL (small build) | 90% | 97.3% lines, 93.0% branches | not measured | `make coverage` |
| Formal proofs (small build) | all pass | 17 of 17 tasks | | `make formal` |
| Planted faults | all caught, at most 2 waived | 24 killed, 4 proved equivalent, 2 waived | | `make mutants` |
| Setup slack at 450 MHz, synthesis estimate before layout | 0 or more | +10 ps | +43 ps | `make synth` |

The accuracy targets are missed, and `accuracy` fails on both builds. Its
reasons and every other open point are listed in `doc/known_issues.rst`. The
self-test and the SECDED code are not built yet, and the layout (`make pnr`)
has not been run.
