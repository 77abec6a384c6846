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
A run of `.ci/run` on a clean clone took 39 minutes on eight cores with this
order. Each step
writes its log under `build/` (`build/logs/test` for the tests), and `make ci`
closes with one line per check and the report of any check that failed.
`make test/NAME` runs one test of the report's list (`make test/smoke-small`)
and fails with it. The tools used for each step and their versions are listed in
`tools/README.rst`.

## Version 1.0

The ID register reads version 1.0, and every feature of the requirements is
built. The release sign-off is not complete (`doc/known_issues.rst`). The
large build's units were laid out and proved on earlier RTL, and the units
changed since then were not laid out again. The small build's fourth layout,
of the RTL before the changes below, routes every net with no DRC violation
and no negative slack at either corner, and its proof now runs unit by unit,
but only 4 of its 12 unit proofs passed in that run (`syn/README.rst`). The
QR array works on 27-bit words with 24 micro-rotations where the requirements
name 20-bit CORDIC cells, because neither 20-bit nor 24-bit words reach the
accuracy target (numeric precision section of `doc/microarchitecture.rst`).

The changes since the previous state of the repository:

- The basis and QR words are 27 bits with 24 micro-rotations, chosen in the
  emulation on tuning seeds so that the worst offset error stays under half
  the target. Both accuracy targets are met, also at the held-out seeds.
  RANK_FLOOR resets to 0x14 by its residue rule.
- Admission holds a fetch until its predicted match start lies within a
  window (ADMIT_WINDOW), because two jobs admitted back to back from idle
  missed the latency target with the longer QR array.
- In the safe state no new AXI address is presented from its first cycle,
  and accepted writes complete their bursts. A bus timeout (source 21,
  BUS_TIMEOUT) ages the oldest read and the oldest write, also while other
  transactions move.
- The own alive counter resumes once a stage-watchdog hang ends.
- A descriptor read dropped by DESC_CONS lands without its stream checks, and
  DESC_BASE is refused while the ring is enabled or has a descriptor read
  outstanding. The ring-state refusals are decided once in hd_jobs_regs.
- A skip count brought to SKIP_LIMIT by a committing one-beat object now
  raises the resync source.
- The engine clear also waits for the codebook reads in the SECDED decoders,
  so every read is counted and an uncorrectable word invalidates its bank.
- New tests: `safe_entry_write`, `safe_entry_read`, `bus_timeout`,
  `own_alive_hang`, `ecc_drain`, `meet_descbase` and `latency_pair`, a bus
  protocol checker in every top-level test, exact resync and ECC outcomes in
  `random` and `random_full`, and sharper `ctrl_watchdog`, `ctrl_retry`,
  `ctrl_alive`, `meet_watchdog` and `meet_timer`. Planted faults M46 to M51
  cover the changed lines.

## Measured results

Figures from this repository, each with the make target that measured it.
Tests are run in Verilator at seed 1 unless the row says otherwise. The
targets are those of the requirements.

| Figure | Target | Small build | Large build | Make target |
|---|---|---|---|---|
| Cycles per record, 2,000 jobs, reads of 100 to 400 cycles, write back-pressure, seeds 1 / 2 / 3, team simulator | 256 small, 512 large | 256.0000 / 255.9999 / 255.9999 | 512.0001 / 511.9999 / 512.0001 | `make random-start/throughput-small` and `-large`, other seeds by `SEED=n dv/run.sh` |
| Worst latency, last snapshot beat to last record beat (cycles), seeds 1 / 2 / 3, team simulator | 3,000 (large) | 1,573 / 1,554 / 1,566 | 2,639 / 2,873 / 2,660 | same runs |
| Latency of the second of two jobs admitted back to back from idle (reads of 400 and 100 cycles), worst of 6 pairs, team simulator | 3,000 (large) | no target | 2,956 | `make random-start/latency_pair-large` |
| Cycles per record with the self-test every 1 ms (450,000 cycles), team simulator | within 1% of the above | 256.0818 (+0.03%) | 512.5435 (+0.11%) | `make random-start/throughput_st-small` and `-large` |
| Qualifying scenes with the model's peak indices, 2,000 scenes, seed 1, team simulator | 99% | 99.9% (1,024 of 1,025) | 100% (698 of 698) | `make random-start/accuracy-small` and `-large` |
| The same at the held-out seeds 4 / 5, team simulator | 99% | 100% (1,015 of 1,015) / 99.9% (1,002 of 1,003) | 100% (697 of 697) / 100% (690 of 690) | `SEED=4` and `SEED=5` by `dv/run.sh` |
| Matched offsets within 0.05 grid step, seeds 1 / 4 / 5, team simulator | all | 3,074 / 3,045 / 3,008, all of them | 2,792 / 2,788 / 2,760, all of them | same runs |
| Cycles from the offending beat to the fault pair, worst of the measured faults | 32 | 11 | 10 | `make test` (`e2e`, `stray`) |
| QR initiation interval (cycles per basis) | 256 small, 512 large | 216 | 432 | `make test` (`unit-qr`) |
| Line and branch coverage of the RTL, top-level tests | 90% each | 98.1% lines, 95.9% branches | 98.1% lines, 96.1% branches | `make coverage` |
| Cover points of the test plan hit | all | 41 of 41 in each build | | `make coverage` |
| Formal proofs (small build) | all pass | 22 of 22 proof tasks, the wrap witness failing as it must | | `make formal` |
| Planted faults | all caught, at most 2 waived | 40 killed, 5 proved equivalent, 2 waived (47 rows) | | `make mutants` |
| Setup slack at 450 MHz with 150 ps held back for wires, synthesis estimate (ps), RTL before this version's fixes | 0 or more | -43 with the units kept apart for the proof (+31 flat) | +3 (units alone on the 27-bit QR word: `hd_qr` +47, `hd_cov` +1; `hd_match` +19 earlier) | `make synth`, `make synth-unit` |
| Top-level tests four-state from X in the team simulator, on the RTL of ad62098 | all pass | every test but `accuracy` (offset target) | every test but `accuracy` (offset target) | `make test-x` |
| Top-level tests from a random start state in the team simulator, on the 27-bit QR word before the other fixes of this version | all pass | all but `meet_ringsize` (since fixed) | all but `meet_ringsize` (since fixed) | `make test-random-start` |
| Gate-level tests (`frame`, `smoke`, `reset`, `e2e`, `alive`, `safe`, `ctrl_*`) on the synthesized small netlist of ad62098, four-state from X, control outputs known after reset | pass | 17 of 17 pass | not run | `make gate` |
| Layout at the WC and BC corners: routed, no DRC, no negative setup or hold slack, routed netlist equal to the RTL | all tops | whole, fourth layout (RTL of 58ac3b5, before this version's fixes): routed with 0 DRC, setup +202 / +1,073 ps and hold +53 / +20 ps at WC / BC, 4 of 12 unit proofs passed (missed) | unit by unit on earlier RTL: 11 of 11 units pass and are proved equal; worst setup +182 / +1,001 ps and worst hold +28 / +17 ps at WC / BC | `make pnr` |

The coverage, formal and planted-fault figures, the Verilator runs of the
measurement tests (throughput 256.0001 and 512.0000 cycles per record, worst
latency 1,570 and 2,663 cycles, self-test cost 256.0818 and 512.5435, and
the accuracy figures of seed 1 above) and every other test of `make test` come
from one run of `.ci/run` on a clean clone of a2410bc, which took 39 minutes
on eight cores. In that run lint, elab, formal and mutants passed, and 144
tests passed and 3 failed. The unit test of hd_jobs still expected the old
RANK_FLOOR reset value, and `meet_watchdog-large` placed its register writes
late because the testbench's record consumer held the register bus, so the
coverage step also failed, because it leaves out a failed test. Both tests
were mended after the run and passed when run alone (`make test/NAME`). A
second run of `.ci/run` on a clean clone of 53d3d81, with the mends, passed
every check in 32 minutes, with 147 tests passing and the same coverage. The
width of the QR word was chosen in the emulation on seeds 1 to 3 of both
builds, and seeds 4 and 5 were held out and run once on the RTL. The
team-simulator figures of the table were measured on the 27-bit RTL, the
large build's throughput and latency at seeds 1 to 3 also with the admission
window. The remaining index misses are classified in the numeric precision
section of `doc/microarchitecture.rst`, and every open point is listed in
`doc/known_issues.rst`.

## Not run

`make pnr`, `make gate`, `make test-x`, `make test-random-start`, `make synth`
and `make model` run outside CI, and none of them was run on the RTL of this
version. The table gives the RTL of each of their last runs. The large build's
netlist is not simulated, and the unit testbenches run in the team simulator
by hand only. The layout flow and its results, with the RTL commit of each
layout, are described in `syn/README.rst`, and the commands of each tool are in
`tools/`.
