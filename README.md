# Herder-DOA

Herder-DOA is a super-resolution angle-of-arrival engine for 77 GHz imaging
radar. It sits after the range-Doppler CFAR stage, fetches each detection's
virtual-array snapshots over AXI4, estimates up to four angles by projection
and parallel matching pursuit, and writes a 64-byte angle record. A ring can
also ask for the MVDR beam weights toward each reported angle, which follow the
angles in a longer record. Every object that it reads or writes carries a data
ID, a sequence counter and a CRC-32.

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
   verdicts|      |    +-----------+   +---------+   +--------+   +----------+   +---------+   +---------+
           |      |    |  hd_cond  |-->| hd_cov  |-->| hd_qr  |-->| hd_match |-->| hd_peak |-->| hd_mvdr |--> results
           |      |    | calibrate |   | R, FB,  |   | CORDIC |   | 64 cMAC  |   | top-K,  |   | U z = y |   to hd_jobs
           |      |    | normalize |   | basis,  |   | Givens,|   | |Q^H a|^2|   | interp. |   | weights |
           |      |    |           |   | R_l     |   | MVDR   |   |          |   |         |   | factors |
           |      |    +-----^-----+   +---------+   +--------+   +----^-----+   +---------+   +----+----+
           |      | commands |  committed slots                        | bank words, fetch <-------+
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
- MVDR beam weights for the rings that set RING_CTRL.WEIGHTS: the loaded
  covariance R_l formed in hd_cov, its complex Givens QR in an MVDR pass of
  the same QR array (two sweeps through a recirculation buffer when N exceeds
  the row processors), and hd_mvdr, which reads the peaks' codewords through
  the match engine and solves for w = R_l^-1 a / (a^H R_l^-1 a) with 4 complex
  MACs (2 small), a complex divisor and one exponent per vector. The weights
  follow the angles in a 336-byte record (172 small) in 512-byte slots (256
  small), written as one burst and retried whole. A self-test can run the
  weights too.

The specification is `doc/interface.rst`, the contracts between units are in
`doc/microarchitecture.rst`, and the design review is `doc/design_review.rst`.
Software includes `sw/hd_doa_regs.h`.

## Building and testing

```
make lint       # Verilator -Wall and slang on both builds
make elab       # design check of both builds: no latch, loop, undriven or multiply driven net, no read past an array's end
make formal     # SymbiYosys proofs of slot, bank, CRC, record-order and MVDR pairing rules (small build)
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
A run of `.ci/run` on a clean clone took 32 minutes on eight otherwise idle
cores (36a6934) and 46 minutes on eight cores that also ran a layout
(669407b). Each step writes its log under `build/` (`build/logs/test` for
the tests), and `make ci` closes with one line per check and the report of
any check that failed. `make test/NAME` runs one test of the report's list
(`make test/smoke-small`) and fails with it. The tools used for each step and
their versions are listed in `tools/README.rst`.

## Version 1.0 and the MVDR weights

The ID register reads version 1.0, and every feature of the requirements is
built. The QR array works on 27-bit words with 24 micro-rotations where the
requirements name 20-bit CORDIC cells, because neither 20-bit nor 24-bit
words reach the accuracy target (numeric precision section of
`doc/microarchitecture.rst`). Both builds were signed off on the release RTL
(781b6f6 and the commits the results table names): the small build laid out
whole and the large build unit by unit, every top routed with no DRC
violation and no negative slack at either corner, and every routed netlist
proved equal to its RTL (`syn/README.rst`). The small build misses the
synthesis estimate with the 150 ps held back by 63 ps.

The MVDR beam weights, the first item of the later work, are now built in RTL,
wired in both builds and tested at unit and top level. Their closure
(coverage goals of their own, synthesis and layout of both builds, the
team-simulator and gate-level runs) has not been done, so the sign-off above
covers the RTL before them. Open points of both are listed in
`doc/known_issues.rst`.

The changes since the previous state of the repository:

- MVDR weights: RING_CTRL.WEIGHTS (refused unless the ring is disabled and
  idle), the load_frac descriptor field, ST_MVDR for the self-test, the
  loaded matrix and its buffer in hd_cov, the MVDR pass of hd_qr with its
  recirculation and factor buffers, the codeword fetch of hd_match between
  passes, the new unit hd_mvdr under `rtl/mvdr/`, the second bank count port
  of hd_cb, the long record in hd_jobs, hd_e2e and hd_axi, the QR time of
  weights jobs in admission, and the signature over the weights. The
  specification, the unit contracts, the numeric definition and error budget
  (`dv/scripts/hd_mvdr.py`), the design review's DR19 to DR23 and the test
  plan cover them.
- Tests: 14 top-level tests of the weights in each build (`mvdr_*`), a unit
  testbench of hd_mvdr against the emulation bit for bit, MVDR cases in the
  QR, covariance, match, codebook, job, e2e, AXI and safety unit tests, a
  formal proof that hd_mvdr pairs every weights token with its own factor
  (`hd_fv_mvdr`, also as SVA in both testbenches), and planted faults M52 to
  M59.
- RANK_FLOOR resets to 0x40 (was 0x14), twice the largest residue of a
  dependent column that a search of the array's model found (22), with the
  search in `dv/scripts/hd_floor_search.py` and the worst bases as directed
  QR cases. The accuracy runs give the same figures as before.
- Named widths in the job, check, record, self-test and inbound checker
  units, hd_cov, hd_qr_shadow and hd_axi_age, with hd_cov's statements one
  to a line. A property of hd_axi_age now fails on a second timeout of one
  entry without a new start.
- Testbench: every check of FAULT_STATUS and FAULT_ENABLE covers all 22
  sources, the bus checker ends the oldest write of the B response's ID,
  and the testbench compiles in the team simulator without warnings. The
  placed register accesses of the meet tests go through the APB host's
  placed-access check, which fails an access held up by the record consumer.

## Measured results

Figures from this repository, each with the make target that measured it and
the RTL commit it was measured on. The targets are those of the
requirements. The RTL of 781b6f6 and that of eac9a8d differ only by the reset
value of ADMIT_WINDOW in the large build (2,200 and 2,100 cycles).

| Figure | Target | Small build | Large build | Make target, RTL |
|---|---|---|---|---|
| Cycles per record, 2,000 jobs, reads of 100 to 400 cycles, write back-pressure, Verilator seed 1 | 256 small, 512 large | 256.0001 | 512.0001 | `make test` (`throughput`), 669407b |
| The same in the team simulator, seeds 1 / 2 / 3 | 256 small, 512 large | 256.0000 / 255.9999 / 255.9999 | 512.0001 / 512.0000 / 512.0001 | `SEED=n dv/run.sh throughput BUILD` from a random start state, eac9a8d |
| Worst latency, last snapshot beat to last record beat (cycles), Verilator seed 1 | 3,000 (large) | 1,570 | 2,654 | `make test` (`throughput`), 669407b |
| Latency of the second of two jobs admitted back to back from idle (reads of 400 and 100 cycles), worst of 6 pairs, team simulator | 3,000 (large) | no target | 2,856 | `make random-start/latency_pair-large`, eac9a8d |
| Worst latency with every record write held 50 cycles, pairs and streams from idle, team simulator | 3,000 (large) | no target | 2,908 | `make random-start/latency_wbp-large`, eac9a8d |
| Cycles per record with the self-test every 1 ms (450,000 cycles), Verilator seed 1 | within 1% of the above | 256.0818 (+0.03%) | 512.5435 (+0.11%) | `make test` (`throughput_st`), 669407b |
| Qualifying scenes with the model's peak indices, 2,000 scenes, Verilator seed 1 | 99% | 99.9% (1,024 of 1,025) | 100% (698 of 698) | `make test` (`accuracy`), 669407b |
| Matched offsets within 0.05 grid step, Verilator seed 1 | all | 3,074 of 3,074 | 2,792 of 2,792 | same run |
| Peak indices at the held-out seeds 4 / 5, team simulator | 99% | 100% (1,015 of 1,015) / 99.9% (1,002 of 1,003) | 100% (697 of 697) / 100% (690 of 690) | `SEED=n dv/run.sh accuracy BUILD`, 40fd0f9 (the estimator's RTL is unchanged since) |
| Cycles from the offending beat to the fault pair, worst of the measured faults | 32 | 11 | 10 | `make test` (`e2e`, `stray`), 53d3d81 |
| QR initiation interval (cycles per basis) | 256 small, 512 large | 216 | 432 | `make test` (`unit-qr`), 53d3d81 |
| Line and branch coverage of the RTL, top-level tests | 90% each | 98.1% lines, 95.9% branches | 98.1% lines, 96.1% branches | `make coverage`, 669407b |
| Cover points of the test plan hit | all | 41 of 41 in each build | | `make coverage`, 669407b |
| Formal proofs (small build) | all pass | 22 of 22 proof tasks, the wrap witness failing as it must | | `make formal`, 669407b |
| Planted faults | all caught, at most 2 waived | 40 killed, 5 proved equivalent, 2 waived (47 rows) | | `make mutants`, 669407b |
| Setup slack at 450 MHz with 150 ps held back for wires, synthesis estimate (ps) | 0 or more | -63 with the units kept apart for the proof (missed) | +3 | `make synth`, 781b6f6 |
| Top-level tests four-state from X, team simulator | all pass | 65 of 65 | 66 of 66 | `make test-x`, 781b6f6 |
| Top-level tests from a random start state, team simulator | all pass | 65 of 65 | 66 of 66 | `make test-random-start`, 781b6f6 |
| Gate-level tests (`frame`, `smoke`, `reset`, `e2e`, `alive`, `safe`, `ctrl_*`) on the synthesized netlist, four-state from X, control outputs known after reset | pass | 17 of 17 | not run | `make gate`, 781b6f6 |
| Layout at the WC and BC corners: routed, no DRC, no negative setup or hold slack, routed netlist proved equal to the RTL | all tops | whole: routed with 0 DRC, setup +197 / +1,040 ps and hold +55 / +23 ps at WC / BC, 12 of 12 unit proofs proved (d4b83d9) | 11 of 11 units pass and are proved equal, worst setup +165 / +896 ps and worst hold +28 / +19 ps at WC / BC | `make pnr`, 781b6f6 for the large units but hd_jobs (eac9a8d) and hd_peak (5f2036f) |

The MVDR weights, measured on the RTL of d819234 (Verilator, seed 1) in the
run of `.ci/run` below, unless the row names a unit test or the emulation.
The targets are those of the architecture's MVDR section.

| Figure | Target | Small build | Large build | Make target |
|---|---|---|---|---|
| Cycles per weights record, 2,000 jobs at the target sizes (load_frac 0x148), reads of 100 to 400 cycles, write back-pressure | 768 small, 1,536 large | 674.0001 | 1,480.0015 | `make test` (`mvdr_throughput`) |
| Worst latency of a weights job in that stream (cycles) | 5,000 (large) | 3,363 (no target) | 3,503 | same run |
| Worst DoA latency in a 1:3 mix with weights jobs, 800 jobs | 3,000 (large) | 2,144 (no target) | 2,735 | `make test` (`mvdr_mixed`) |
| Weight vectors within 1% of the float model, load_frac drawn from 1 up, 200 scenes | 99% | 600 of 600 (worst 0.12%) | 800 of 800 (worst 0.16%) | `make test` (`mvdr_accuracy`) |
| The same at load_frac = 0 | measured | 600 of 600 (worst 0.19%) | 800 of 800 (worst 0.50%) | `make test` (`mvdr_accuracy0`) |
| Worst abs(w^H a - 1) over every vector of the stream and accuracy runs | 1% | 0.09% | 0.08% | `make test` (`mvdr_*`) |
| Weight vectors within 1% of the float model, 2,000 scenes a build, load_frac log-uniform over 1 to 4,096, emulation | 99% | 6,000 of 6,000 (worst 0.14%) | 8,000 of 8,000 (worst 0.23%) | `python3 dv/scripts/hd_mvdr.py budget` |
| QR occupancy of a weights job (cycles) | within the record target | 674 | 1,424 | `make test` (`unit-qr`) |
| hd_mvdr, factor and peaks to result (cycles) | about 500 | 469 | 517 | `make test` (`unit-mvdr`) |

The run of `.ci/run` on a clean clone of 861af25 with an empty HOME passed
lint, elab, formal (24 of 24 proof tasks), mutants (53 rows: 45 killed, 6
proved equivalent, 2 waived) and test (184 passed, none failed) in 34
minutes on eight cores, and failed coverage only because four waivers of
hd_e2e_check still named the lines before the width names moved them. With
the waivers moved (d819234, no RTL change), `dv/coverage.sh` on the data of
that run passes: 98.3% lines and 95.4% branches small, 98.1% and 95.4% large,
41 of 41 cover points in each build. The DoA figures of that run are those of
the table above (256.0001 and 511.9999 cycles per record, worst latencies of
1,576 and 2,657 cycles, accuracy unchanged). `.ci/run` was not run again after
d819234. After it only documents changed, and the top level's literal widths
took the equal named widths of hd_pkg (ee08cf2, lint and elab pass).

The Verilator figures and every other test of `make test` come from one run
of `.ci/run` on a clean clone of 669407b with an empty HOME, which passed
every check (lint, elab, formal, mutants, 154 tests passed and none failed,
coverage) in 46 minutes on eight cores that also ran a layout and its proofs.
Its RTL is that of eac9a8d. In that run `latency_pair` gave 2,856 cycles and
`latency_wbp` 2,904 cycles at worst. A second run on a clean clone of
36a6934, after which only the layout's hooks changed, passed every check with
the same figures in 32 minutes. The width of the QR word was chosen in
the emulation on seeds 1 to 3 of both builds, and seeds 4 and 5 were held out
and run once on the RTL. The remaining index misses are classified in the numeric precision
section of `doc/microarchitecture.rst`, and every open point is listed in
`doc/known_issues.rst`.

## Not run

`make pnr`, `make gate`, `make test-x`, `make test-random-start`, `make synth`
and `make model` run outside CI. `make model` was not run on this version,
and the others were run as the table states, on the RTL before the MVDR
weights. None of them was run on the RTL with the MVDR weights, except
`make synth-unit UNIT=hd_mvdr` (a miss, in `doc/known_issues.rst`). The large build's netlist is not
simulated, and the unit testbenches run in the team simulator by hand only.
The layout flow and its results, with the RTL commit of each layout, are
described in `syn/README.rst`, and the commands of each tool are in `tools/`.
