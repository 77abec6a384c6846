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
  validation, an admission credit and a window on the predicted match start,
  and completion rings advanced in order over acknowledged records, with write
  retry.
- End-to-end checks of every inbound object at full bus width: CRC-32 (IEEE
  802.3), data ID, length, and a per-stream counter window with a skip count
  and a forward-jump rule, so a failed object never locks a stream.
- Estimator: per-channel calibration, block-floating-point normalization,
  spatial smoothing, Hermitian covariance with forward-backward averaging, a
  folded complex Givens QR array of 27-bit CORDIC cells, a MAC array scoring
  every codeword of a bank by its squared projected norm, and a peak search
  with plateau, threshold, top-K and quadratic interpolation rules.
- Codebook banks that load only from objects that pass every check and are
  never reloaded under a job that uses them, with a (39,32) SECDED code on
  every sample: single-bit errors corrected and counted, double-bit errors
  poisoning the job and invalidating the bank.
- Safety unit with per-source enables, classes and sticky status, a dual-rail
  fault pair, a safe state that leaves no burst open on the bus, stage
  watchdogs, a bus timeout on the oldest read and write, alive monitoring of
  four sources and the engine's own alive counter.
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
make test-random-start # the top-level tests in the team simulator from a random start state (not in CI)
make test-x     # the top-level tests in the team simulator, four-state from X (not in CI)
make gate       # frame, smoke, reset, e2e, alive, safe and the ctrl_* tests on the small build's netlist, four-state from X, outputs known after reset (not in CI)
make model      # Rumur models of the read path and the checker pipeline (not in CI)
make synth      # synthesis of both builds at 450 MHz (not in CI); make synth-unit UNIT=name for one unit
make pnr        # layout of the small build whole and the large build unit by unit, with equivalence (not in CI); PNR_TOP=name for one
make throughput SEED=2 # the throughput measurement of both builds at another seed
```

CI runs `bash .ci/run`, which installs NumPy and SciPy when they are missing
and runs `make ci` (lint, elab, formal, mutants, test and coverage). Every
test, proof task and planted fault is a make job of its own, so `make ci`,
`make test`, `make formal` and `make mutants` run them side by side within one
budget of `nproc` jobs (`PARALLEL=N` or `make -jN` sets another), and the
simulator's compiles and the equivalence proofs take their jobs from the same
budget. The four testbenches are compiled first, while lint, elab, the formal
proofs, the planted faults and the unit tests run beside the compiles, and
each top-level test starts, the longest first, once its testbench is built.
The last full run of `.ci/run` took 66 minutes on eight cores shared with
layout runs, before this order. Each step
writes its log under `build/` (`build/logs/test` for the tests), and `make ci`
closes with one line per check and the report of any check that failed.
`make test/NAME` runs one test of the report's list (`make test/smoke-small`)
and fails with it. The tools used for each step and their versions are listed in
`tools/README.rst`.

## Version 1.0

The ID register reads version 1.0, and every feature of the requirements is
built. The release sign-off is not complete. The large build passes its
layout sign-off unit by unit. The small build's third layout routes every net
with no DRC violation and no negative slack at either corner, but no layout of
the small build has a finished equivalence proof, and that layout is of the
RTL before the last fixes below (`doc/known_issues.rst`). The QR array works on
27-bit words with 24 micro-rotations where the requirements name 20-bit CORDIC
cells, because neither 20-bit nor 24-bit words reach the accuracy target
(numeric precision section of `doc/microarchitecture.rst`).

The changes since the previous state of the repository:

- The specification gives the outcome of every meeting of requests on a ring,
  register or admission of hd_jobs. A stopped ring refuses ENABLE until its
  recovery's DESC_CONS write, RING_SIZE is refused while the ring holds
  descriptors read under the old size, and a write to an undefined
  calibration address is only a bus error.
- A codebook load started during an engine-reset drain makes its bank INVALID
  and is dropped by the clear, where it used to leave the bank VALID with the
  old codebook.
- The engine clear waits for the checker of hd_e2e, so that the faults of the
  last drained beats are raised, and stray R and B beats in the clear cycle
  are reported.
- An alive strobe that comes with the expiry at WIN_MAX + 1 is part of the
  expiry only.
- The small build's layout keeps cells off the pin edges of the score RAMs.
- New top-level tests: the `meet_*` tests of the specification's contention
  outcomes, the `review_*` tests of the cross-unit review and `random_full`
  (codebook bit flips, the self-test under traffic and record retries that run
  out). `make test-x` runs the top-level tests from X in the team simulator,
  `make gate` runs 17 tests on the small build's netlist, and four planted
  faults (M42 to M45) cover the AXI write engine.

## Measured results

Figures from this repository, each with the make target that measured it.
Tests are run in Verilator at seed 1 unless the row says otherwise. The
targets are those of the requirements.

| Figure | Target | Small build | Large build | Make target |
|---|---|---|---|---|
| Cycles per record, 2,000 jobs, reads of 100 to 400 cycles, write back-pressure, seeds 1 / 2 / 3, team simulator | 256 small, 512 large | 256.0000 / 255.9999 / 255.9999 | 512.0001 / 511.9999 / 512.0001 | `make random-start/throughput-small` and `-large`, other seeds by `SEED=n dv/run.sh` |
| Worst latency, last snapshot beat to last record beat (cycles), seeds 1 / 2 / 3, team simulator | 3,000 (large) | 1,573 / 1,554 / 1,566 | 2,696 / 2,792 / 2,694 | same runs |
| Cycles per record with the self-test every 1 ms (450,000 cycles), team simulator | within 1% of the above | 256.0818 (+0.03%) | 512.5435 (+0.11%) | `make random-start/throughput_st-small` and `-large` |
| Qualifying scenes with the model's peak indices, 2,000 scenes, seed 1, team simulator | 99% | 99.9% (1,024 of 1,025) | 100% (698 of 698) | `make random-start/accuracy-small` and `-large` |
| The same at the held-out seeds 4 / 5, team simulator | 99% | 100% (1,015 of 1,015) / 99.9% (1,002 of 1,003) | 100% (697 of 697) / 100% (690 of 690) | `SEED=4` and `SEED=5` by `dv/run.sh` |
| Matched offsets within 0.05 grid step, seeds 1 / 4 / 5, team simulator | all | 3,074 / 3,045 / 3,008, all of them | 2,792 / 2,788 / 2,760, all of them | same runs |
| Cycles from the offending beat to the fault pair, worst of the measured faults | 32 | 11 | 10 | `make test` (`e2e`, `stray`) |
| QR initiation interval (cycles per basis) | 256 small, 512 large | 216 | 432 | `make test` (`unit-qr`) |
| Line and branch coverage of the RTL, top-level tests | 90% each | 98.1% lines, 95.8% branches | 98.2% lines, 96.0% branches | `make coverage` |
| Cover points of the test plan hit | all | 41 of 41 in each build | | `make coverage` |
| Formal proofs (small build) | all pass | 22 of 22 proof tasks, the wrap witness failing as it must | | `make formal` |
| Planted faults | all caught, at most 2 waived | 34 killed, 5 proved equivalent, 2 waived (41 rows) | | `make mutants` |
| Setup slack at 450 MHz with 150 ps held back for wires, synthesis estimate (ps) | 0 or more | +31 | +3 (units alone: `hd_qr` +47, `hd_match` +19, `hd_cov` +1) | `make synth`, `make synth-unit` |
| Top-level tests four-state from X in the team simulator, on the RTL before the `meet_*`, `review_*` and `random_full` tests and fixes | all pass | every test but `accuracy` (offset target) | every test but `accuracy` (offset target) | `make test-x` |
| Top-level tests from a random start state in the team simulator, each run by the command of `make test-random-start` | all pass | 58 of 59 pass, `meet_ringsize` fails (listed) | 58 of 59 pass, `meet_ringsize` fails (listed) | `make test-random-start` |
| Gate-level tests (`frame`, `smoke`, `reset`, `e2e`, `alive`, `safe`, `ctrl_*`) on the synthesized small netlist of the same RTL, four-state from X, control outputs known after reset | pass | 17 of 17 pass | not run | `make gate` |
| Layout at the WC and BC corners: routed, no DRC, no negative setup or hold slack, routed netlist equal to the RTL | all tops | whole, third layout (RTL before the last fixes): routed with 0 DRC, setup +287 / +1,089 ps and hold +50 / +19 ps at WC / BC, proof without a verdict (missed) | unit by unit: 11 of 11 units pass and are proved equal; worst setup +182 / +1,001 ps and worst hold +28 / +17 ps at WC / BC | `make pnr` |

The coverage, formal and planted-fault figures come from the last full run of
`.ci/run`, on a clean clone of the RTL of this version (fc8a87a). That run
failed two checks, which were then mended. The safety unit test's own alive
model still judged a strobe at WIN_MAX + 1 as a stall, which the alive fix of
this version makes an expiry alone, and four coverage waivers named guard lines
of hd_e2e_check that had moved by two lines. After the mends the safety unit
test passed on both builds and the coverage step passed over the data of that
run, with the figures above. Every other check passed, with 128 tests passing
and the four listed failures, two of which were the `accuracy` tests of the
offset target. The QR array was then widened to 27-bit words with 24
micro-rotations for that target. The width was chosen in the emulation on
seeds 1 to 3 of both builds, and seeds 4 and 5 were held out and run once on
the RTL. The throughput, latency, self-test cost and accuracy figures above,
and those of the QR unit test and of the synthesis of `hd_qr` and `hd_cov`
alone, are of the 27-bit RTL. The top-level runs of it were made in the team
simulator from a random start state. The remaining index misses are
classified in the numeric precision section of `doc/microarchitecture.rst`,
and every open point is listed in `doc/known_issues.rst`.

## Not run

`make pnr`, `make gate`, `make test-x`, `make test-random-start`, `make synth`
and `make model` run outside CI, and the figures above are from their last
runs. `make test-x` and `make gate` ran on the RTL of ad62098, before the
fixes of the `meet_*` and `review_*` tests. The new `meet_*`, `review_*` and `random_full` tests
ran in Verilator on this version (in CI) and partly in the team simulator. The
large build's netlist is not simulated, and the unit testbenches run in the
team simulator by hand only. `make synth` of the whole builds was not run
again on this version, whose RTL changes were laid out unit by unit. The
layout flow and its results, with the RTL commit of each layout, are described
in `syn/README.rst`, and the commands of each tool are in `tools/`.

On the 27-bit QR word, `make coverage`, `make formal`, `make mutants`, `make
synth`, `make pnr` and `make gate` were not run, and the layouts of `hd_qr` and
`hd_cov` are of the 24-bit RTL. Its top-level tests ran in the team simulator.
In Verilator (plain build, without coverage) only these runs were repeated,
and all passed: `accuracy` at seeds 1, 4 and 5 of both builds with the figures
above, `throughput` at seeds 1, 2 and 3 of the small build (256.0001, 256.0001
and 255.9999 cycles per record, worst latency 1,570, 1,577 and 1,558 cycles)
and seed 1 of the large build (512.0000, worst latency 2,663), `throughput_st`
(256.0818 and 512.5435), and `rank`, `meet_rank_copy`, `selftest` and `smoke`
of both builds and `fullscale` of the small build. The unit tests `unit-qr` of both builds and the covariance
testbench of `unit-front` (alone, at seeds 1 and 2) ran in Verilator.
