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
  never reloaded under a job that uses them, with a (39,32) SECDED code on
  every sample: single-bit errors corrected and counted, double-bit errors
  poisoning the job and invalidating the bank.
- Safety unit with per-source enables, classes and sticky status, a dual-rail
  fault pair, safe state, stage watchdogs, alive monitoring of four sources
  and the engine's own alive counter.
- A periodic known-answer self-test job with a CRC-32 signature of its scores
  and peaks, run through the whole datapath ahead of the rings.
- Stray AXI R and B beats dropped and reported, and register writes that meet
  running state refused and reported, so that no write corrupts the block.

The specification is `doc/interface.rst`, the contracts between units are in
`doc/microarchitecture.rst`, and the design review is `doc/design_review.rst`.
Software includes `sw/hd_doa_regs.h`.

## Building and testing

```
make lint       # Verilator -Wall and slang on both builds
make elab       # design check of both builds: no latch, loop, undriven or multiply driven net, no read past an array's end
make formal     # SymbiYosys proofs of slot, bank, CRC and record-order rules (small build)
make mutants    # the planted-fault table, each fault applied to a copy and run against its test
make test       # unit and top-level tests, closing with "N passed, N failed"
make coverage   # line, branch and cover-point coverage of both builds from the top-level tests
make test-4state # the top-level tests in the team simulator from a random start state (not in CI)
make gate       # frame on the small build's netlist, four-state from X, outputs known after reset (not in CI)
make model      # Rumur models of the read path and the checker pipeline (not in CI)
make synth      # synthesis of both builds at 450 MHz (not in CI); make synth-unit UNIT=name for one unit
```

CI runs `bash .ci/run`, which installs NumPy and SciPy when they are missing
and runs `make ci` (lint, elab, formal, mutants, test and coverage). The tools
used for each step and their versions are listed in `tools/README.rst`.

## Measured results

Figures from this repository, each with the make target that measured it.
Tests are run in Verilator at seed 1 unless the row says otherwise. The
targets are those of the requirements.

| Figure | Target | Small build | Large build | Make target |
|---|---|---|---|---|
| Cycles per record, 2,000 jobs, reads of 100 to 400 cycles, write back-pressure | 256 small, 512 large | 256.000 | 512.000 | `make test` (`throughput`) |
| Worst latency, last snapshot beat to last record beat (cycles) | 3,000 (large) | 1,320 | 2,662 | `make test` (`throughput`) |
| Cycles per record with the self-test every 1 ms (450,000 cycles) | within 1% of the above | 256.082 (+0.03%) | 512.543 (+0.11%) | `make test` (`throughput_st`) |
| Qualifying scenes with the model's peak indices, 2,000 scenes, seed 1 | 99% | 94.6% (missed) | 94.0% (missed) | `make test` (`accuracy`) |
| The same at seed 2, on which no setting was chosen | 99% | 97.2% (missed) | 94.5% (missed) | `make -k accuracy SEED=2` |
| Matched offsets within 0.05 grid step, seed 1 / seed 2 | all | 93.1% / 93.9% (missed) | 95.9% / 95.6% (missed) | `make test`, `make -k accuracy SEED=2` |
| Cycles from the offending beat to the fault pair, worst of 22 measured faults | 32 | 10 | 10 | `make test` (`e2e`, `stray`) |
| QR initiation interval (cycles per basis) | 256 small, 512 large | 192 | 384 | `make test` (`unit-qr`) |
| Line and branch coverage of the RTL, top-level tests | 90% each | 97.9% lines, 94.7% branches | 98.0% lines, 95.2% branches | `make coverage` |
| Cover points of the test plan hit | all | 41 of 41 in each build | | `make coverage` |
| Formal proofs (small build) | all pass | 21 of 21 proof tasks, and the wrap witness fails as it must | | `make formal` |
| Planted faults | all caught, at most 2 waived | 29 killed, 4 proved equivalent, 1 waived (34 rows) | | `make mutants` |
| Setup slack at 450 MHz with 150 ps held back for wires, synthesis estimate | 0 or more | -10 (missed) | -105 (missed; `hd_qr` alone -32, `make synth-unit`) | `make synth` |

The accuracy targets are missed, and `accuracy` fails on both builds. The
miss is classified in the numeric precision section of
`doc/microarchitecture.rst`, and it and every other open point are listed in
`doc/known_issues.rst`. The layout (`make pnr`) has not been run.
