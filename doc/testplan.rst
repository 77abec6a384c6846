Test plan
=========

The top-level testbench (``dv/tb``) drives ``hd_doa`` through its ports only.
Behavioral models stand in for the host on APB, the range-Doppler processor
that writes protected snapshot blocks, an AXI memory, the four alive sources
and a safety manager that watches the fault pair. A transaction-level
reference model of rings, object checks and records predicts every record,
and the scoreboard compares each record written with an OKAY response field
by field. Expected angles come from the floating-point model in
``dv/scripts/hd_model.py`` (NumPy and SciPy), which the scene generator
``dv/scripts/hd_scene.py`` runs on every scene it writes.

Running
-------

``dv/run.sh TEST BUILD [SIMULATOR]`` builds the testbench once per build in
``build/verif/BUILD`` and runs one test. It exits with a non-zero status when
the test fails. ``SEED`` selects the seed (1 by default), ``JOBS`` the job count
of the measurement tests (2,000 by default), and ``PLUSARGS`` passes further
plusargs. Verilator runs with ``--assert``, ``--x-assign unique``,
``--x-initial unique`` and ``+verilator+rand+reset+2``. Another simulator is
called through the variable ``SIM_CMD_<name>`` with the file list, the seed and
the plusargs. The list of tests and builds is ``dv/tests.txt``. With
``NETLIST`` set to a netlist of the small build and ``CELL_MODELS`` to the cell
model files, ``dv/run.sh`` runs the test on the netlist in
``build/gate/small`` (see Gate-level test).

With ``COVERAGE=1`` the Verilator build adds line, branch and user coverage,
is placed in ``build/cov/BUILD`` and writes one coverage file per test and
seed. ``make test`` runs the top-level tests in that build, except the
measurement tests (``throughput``, ``throughput_st`` and ``accuracy``), which
run in the plain build. Each test is a make job of its own, with its log in
``build/logs/test`` (``make test/accuracy-small`` runs one and fails with it).
``make test`` and ``make ci`` run every test to its verdict and fail in the
report that follows. The measurement tests start first because they take
longest. ``dv/coverage.sh`` (``make coverage``) merges the files
of each build, runs any test whose file is missing or older than the sources,
prints line and branch coverage of the files under ``rtl/`` per unit and in
total, and lists every cover point with its hit count. It fails when either
total of either build is below 90%, when a cover point is not hit, and on a
missing file, a failed test or a line it cannot parse. The points left out
are listed with their reasons in ``dv/coverage_waivers.txt``.

The testbench is lint clean under ``verilator --lint-only -Wall --timing`` with
the RTL's lint configuration (``rtl/lint.vlt``), the file list of either build
and ``--top-module tb``. The waivers at the top
of each testbench file give their reason.

Every test has a cycle watchdog (``+TIMEOUT``), and every APB access fails the
test when ``pready`` does not come within 20,000 cycles. A test passes only
when it prints ``TEST PASSED`` and no check has failed.

The unit testbenches in ``dv/unit`` are run by their own ``run.sh`` with the
build as argument, and ``make test`` lists them as ``unit-NAME-BUILD``. Their
scripts share the check of ``dv/sim_check.sh``. A unit run passes only when the
simulator exits with status 0 within ``SIM_TIMEOUT`` seconds (1,800 by
default), prints the pass line of its testbench and prints no error, fatal or
assertion message. The log is searched as well as the status because the
simulator carries on after a failed assertion when its error limit is raised.
A model script that fails, or leaves its case file missing or empty, fails the
run before the build. Every unit testbench fails when it made no check, and
those that queue expected items fail when one is never seen.

Models
------

The memory model returns each read burst after a latency drawn uniformly from
100 to 400 cycles. It returns bursts of one ID in order and interleaves beats
of different IDs at random. AR, AW and W ready and the B delay are random. It
checks every burst for INCR type, full width, at most 16 beats, no 4 KB
crossing, zero attributes and full strobes, and counts the reads in flight.
A test can answer a chosen read beat or record write with SLVERR and mark the
beat that carries a corruption. ``rst_ni`` drops every open transaction of the
model.

The memory model can also send stray beats, each counted as a marked beat:

* an R beat on an ID with no read outstanding,
* an R beat on the ID of an AR that it holds between ARVALID and ARREADY. It
  keeps ARREADY low until an AR waits on an ID with nothing outstanding, sends
  the beat, and raises ARREADY no earlier than the cycle after the beat,
* a B response on a write ID with no write outstanding and no AW waiting.

A stray R beat carries random data and a random RLAST. The ID is chosen among
those that the design has used on that channel, or is fixed by the test.

The safety manager flags a fault pair code other than 2'b01 and 2'b10, and
an unknown control output at any edge from the first one after a reset (see
Gate-level test). After each injected corruption it measures the cycles from
the marked beat (the header beat for ID, length and counter faults, the last
beat for a CRC fault, the error beat for SLVERR) to the fault pair leaving
idle, and fails above 32.

The host recovers a ring after a reset by scanning its completion ring
forward from its own consumer index and expected record counter. It stops at
the first slot whose CRC, counter, data ID or ring index is wrong, then writes
DESC_CONS, REC_COUNTER and CPL_HOST_CONS, resyncs both streams of the ring and
enables it again. A rewritten record must equal the one already accepted.

Accuracy rule
-------------

The accuracy run scores 2,000 random scenes from the scene generator. Each
scene has 1 to 4 sources at 10 to 30 dB SNR and asks for K equal to the build's
maximum (4 in the large build, 3 in the small build) at a threshold of 1/8 of
the maximum. The model reports one peak for every local maximum of its score
curve at or above the threshold, up to K, so the reported count follows the
score curve and not the source count. Sources whose lobes merge give
one peak, sidelobes above the threshold add peaks, and a scene of four sources
in the small build reports at most three. A record matches a scene only when it
has the same number of peaks.

The next candidate of a scene is the highest local maximum of the model's
score curve, found by the peak rules of the specification (threshold
included), that is not among the reported peaks. A scene qualifies when the
lowest reported peak scores at least 0.5 dB above the next candidate, or when
there is no next candidate. No other scene is left out.

Two figures are printed and both must meet their target:

* the share of qualifying scenes whose set of peak indices equals the model's,
  at least 99%,
* the share of matched peaks whose offset lies within 0.05 grid step (1,638
  units of 2^-15) of the model's, all of them.

Ranks are compared where no r_kk lies within 25% of either rank limit, and
the block exponent is compared in every scene. Only the accuracy run judges
the two figures. Every other test prints them over its own scenes.

Tests
-----

The status columns of every table in this plan give the result at seed 1. V
is Verilator, from the run of ``.ci/run`` on 669407b (the RTL of eac9a8d), in
which all 154 runs of ``make test`` passed. S is the team simulator (``make
test-x`` and ``make test-random-start``), run on 781b6f6, where every
top-level test of both builds passed in both runs (see Running the tests),
and test by test on later RTL for the tests that were added or changed after
it, as their sections state. The RTL of eac9a8d differs from that of 781b6f6
only by the reset value of ADMIT_WINDOW in the large build.

==========  ==================================================================  ======================  ============  ============
Test        Checks                                                              Covers                  Small         Large
==========  ==================================================================  ======================  ============  ============
smoke       Reset value of every register, PSLVERR for undefined addresses,     Registers, APB4         V pass,       V pass,
            read-only writes and each refused write, masked address bits, a                             S pass        S pass
            second codebook START while busy, one job end to end
frame       Jobs on all four rings with AW and W back-pressure, every record    Use case 1              V pass,       V pass,
            against the model, IDLE and no fault at the end                                             S pass        S pass
e2e         Corrupted CRC, replayed, reordered, wrong data ID and wrong length  Use case 2, DR4         V pass,       V pass,
            descriptor, snapshot block and codebook load, stray R and B                                 S pass        S pass
            beats: fault code and no angles, other rings continue, fault pair
            within 32 cycles. A job on a bank whose load failed is admitted
            before the next load starts
limits      Every descriptor limit at and one above its value, alignment,       DR2, Kb above N, edge   V pass,       V pass,
            invalid bank, configuration reject source. A job of one codeword                            S pass        S pass
            reports one peak at index 0 with offset 0 and its edge flag
skip        Gap window 1 with a descriptor SLVERR, a snapshot CRC fault, a job  DR3, counter wrap       V pass,       V pass,
            poisoned while the ring's previous snapshot is in flight, and                               S pass        S pass
            snapshot counters 12, 11, 13, 14
slverr      SLVERR mid-snapshot, DECERR on a descriptor, a record write         Use case 5              V pass,       V pass,
            retried once, retries run out (ring stops, writes nothing more),                            S pass        S pass
            host recovery
reset       rst_ni and engine reset with a W burst open and reads               DR4, DR5, use case 5    V pass,       V pass,
            outstanding, then each reset with the block idle, with only reads                           S pass        S pass
            open and with no transfer open while a job computes, recovery
            with every record once after each, then SLVERR on record k, OKAY
            on k + 1, rst_ni, recovery. The first access after rst_ni waits
            for ``pready``. After each engine reset STATUS is read back to
            back and a write is made in the cycle after the read that shows
            IN_SERVICE
rank        All-zero block, one zero channel, two identical channels: rank,     DR6                     V pass,       V pass,
            low-rank flag, no peaks at rank 0                                                           S pass        S pass
alive       Every source: window maximum passes, one past it fails, stall,      Use case 3              V pass,       V pass,
            jump, early, silent expiry, reaction classes 0 to 2, own counter                            S pass        S pass
            in the safe state, a poisoned burst and recovery without resync
classes     Classes 0, 1 and 2 on E2E CRC, AXI read error, alive stall and      Safety                  V pass,       V pass,
            configuration reject: fault pair, SAFE_STATUS, STATUS.SAFE,                                 S pass        S pass
            IRQ_STATUS.error, ``irq_error_o``, FAULT_FIRST, the pair and the
            interrupt after clearing, the safe state kept until an engine
            reset
safe        Safe state from a class-2 source with jobs in the pipeline and a    Safety, review case R3  V pass,       V pass,
            2,000-cycle watchdog bound: no AXI request, no record, no stage                             S pass        S pass
            watchdog, the own counter at its period, kept after the status is
            cleared, left by engine reset and by rst_ni
bank        Bank 1 holds the codewords in reverse order and is reloaded while   Use case 4              V pass,       V pass,
            rings 2 and 3 run on bank 0: a load queued behind a job that                                S pass        S pass
            holds the bank, a job admitted meanwhile (0x41), a failed load
            (0x41 afterwards), a good load. Every record equals the one of the
            same scene and content on a quiet bank, and reversed codewords
            mirror every peak
admission   A ring whose host stops consuming does not block the others,        Admission               V pass,       V pass,
            highest priority first, round-robin among equals                                            S pass        S pass
fullscale   Samples of -32768 with L x S = 256, a plateau across the codebook   DR12, DR8               V pass,       V pass,
                                                                                                        S pass        S pass
stray       Under traffic on all four rings: a stray R beat on an idle ID, a    DR4                     V pass,       V pass,
            stray B response on an idle write ID, six of each, one R beat                               S pass        S pass
            between ARVALID and ARREADY, then six of every kind. The fault
            pair within 32 cycles, FAULT_STATUS holds only the stray source,
            FAULT_FIRST names it, every record is right and every job has
            exactly one
progerr     Ring-position writes to an enabled ring with jobs in flight and to  Registers               V pass,       V pass,
            a disabled ring that is not idle: pslverr, nothing changed,                                 S pass        S pass
            PROG_ERROR bit, programming error source and fault pair, records
            and CPL_PROD right. DESC_CONS written in the first cycle after
            the read that shows IDLE is taken, and the rewound job rewrites
            its record bit for bit. CB_CMD START during a load, a
            calibration write to a set in use, a self-test setup write while
            one is pending (PROG_ERROR bits 4 to 6), the value checks that
            leave PROG_ERROR clear, and a second ENG_RESET during an engine
            reset
throughput  Cycles per record in steady state and worst latency, at read        Throughput, latency,    V pass,       V pass,
            latency 100 to 400 with write back-pressure (2,000 jobs)            DR9                     S pass        S pass
accuracy    Peak indices and offsets over 2,000 random scenes                   Accuracy                V pass,       V pass,
                                                                                                        S pass        S pass
random      About 300 jobs mixing use cases 1 to 5 from the seed (see Random    Use cases 1 to 5, DR3,  V pass,       V pass,
            test)                                                               DR5                     S pass        S pass
random\_    About 200 jobs as in ``random``, with codebook bit flips, the       Use cases 1, 4 and 5,   V pass,       V pass,
full        periodic self-test under traffic and record retries that run        self-test, SECDED, DR5  S pass        S pass
            out (see Random test)
latency\_   Two target jobs on two rings admitted back to back from idle,       Latency, DR15           not listed    V pass,
pair        reads of 400 cycles for the first and 100 for the second, write                             S pass
            back-pressure: each job at most 3,000 cycles from its last
            snapshot beat to its last record beat (see Latency test)
latency\_   ``latency_pair`` and two streams from idle with every record write  Latency, use case 1,    not listed    V pass,
wbp         held 50 cycles on its address or a data beat, and B responses       DR9, DR15                             S pass
            after up to 400 cycles: every job at most 3,000 cycles, one record
            each in ring order (see Latency test)
format      Inbound flags (codebook loads included), reserved descriptor        Object format, use      V pass,       V pass,
            bytes, the unused bits of snap_addr_hi and bytes after the payload  case 2, DR2, DR3        S pass        S pass
            are ignored, and header bytes changed after the CRC fail it.
            Objects that fail several checks get the first code in the
            specified order, and one with an AXI error on its header beat or
            its last beat raises the AXI read source alone. SLVERR on the last
            snapshot beat. Counter jump and age at 2^15 - 1 and 2^15, a jumped
            counter on an object that fails its CRC, a wrap inside a window of
            4 after RESYNC, the counter check off, the skip count held at
            SKIP_LIMIT and capped for jobs poisoned before their fetch, RESYNC
            clearing it, stream STATUS after each step. V x L at the slot
            capacity with L at its maximum and the smallest product above it,
            S at V - N + 1 with V above N, descriptors that break two rules
corner      Runs of 2, 3 and 4 equal codewords inside the codebook and at both  DR6, DR8, edge, use     V pass,       V pass,
            ends, a run cut to 2 by cw_count, a run on a slope, two equal runs  case 4                  S pass        S pass
            (lower index wins), a source past the end of the scored range: the
            strongest peak, its offset and edge flag exactly as the model
            gives them. The rank scenes with record data checked for X,
            BANK_STATUS LOADING during a load. A single flip read by two jobs
            is counted twice, a word with a single and a double flip reports
            one uncorrectable read and poisons a low-rank job with rank and
            flag cleared, a job admitted beside it that does not read the word
            finishes clean, and a double flip read while a reload of the bank
            waits behind the job leaves the load queued. A load with an AXI
            error on a middle beat raises the AXI read and load sources alone
==========  ==================================================================  ======================  ============  ============

``format`` places every object itself, with the header fields, the flags,
the bytes after the payload and the AXI response of each beat chosen per
object, and predicts each fault code with the stream model of the reference
model. ``corner`` loads bank 1 with the codebook of
``dv/tests/cases/corner_BUILD.txt``, which ``hd_scene.py --kind corner``
writes. Runs of codewords there are copies of one codeword, so their scores
are equal, and each scene has one source at 30 dB on such a run or past the
end of its scored range. The model scores equal codewords once, so it sees
the same plateaus.

Bit flips through the RAM backdoor (use case 4) and the self-test are tested
by ``reload`` and ``selftest`` (see Self-test, SECDED and codebook reload),
and under random traffic by ``random_full``.

Every test of ``dv/tests.txt`` runs on both builds except ``latency_pair`` and
``latency_wbp``, which run on the large build only (see Latency test). Sizes
that depend on the build (slot capacity, the limits of N, Kb, K, L, V and
cw_count, the bank count and the bus width) are taken from the configuration struct, and scenes
from the build's own case files.

An earlier run of ``.ci/run`` on a2410bc, with the same RTL as 53d3d81,
failed ``unit-jobs`` of both builds, which still expected the old RANK_FLOOR
reset value, and ``meet_watchdog-large``, whose placed register writes came
late because the record consumer of the testbench held the register bus. Both
tests were mended before 53d3d81. ``make test-x`` last ran on ad62098 and
passed every test of this table then listed but ``accuracy`` (see Team
simulator).

Self-test, SECDED and codebook reload
-------------------------------------

The self-test job runs on the self-test stream and writes no record, so the
testbench observes it through the self-test registers, the fault pair, the
interrupts and the reads with AXI ID 9. The reference model does not compute
scores bit for bit, so the expected signature comes from the emulation
(``dv/scripts/hd_fixed.py``), which ``dv/run.sh`` runs on the self-test
object before the test. The testbench runs the self-test once with source 18
disabled, requires ST_LAST_SIG to equal that signature, writes it into
ST_EXP_SIG, and requires every later run on the same object and bank to pass.
The same scene also runs as a ring job on the self-test bank, and the model
checks its record.

Bits are flipped through the backdoor of the RAM model of each bank
(``flip_bit`` and ``peek`` of ``dut.u_cb.g_bank[b].u_ram``). Bank word
``c * NumCh / MatchElems + w`` holds elements ``w * MatchElems`` onward of
codeword c, in the low ``32 * MatchElems`` bits, with the check bits above
them. Before a flip the data part read with ``peek`` must equal the loaded
samples, and after it exactly the flipped bit must have changed. A single flip
goes into the first word of the strongest peak of the scene that reads it, so
a record would change if the flip were not corrected. A double flip changes
two bits of one sample.

Jobs that name bank 1 are judged by the state of bank 1 when they are
admitted. Before each load every job on bank 1 is waited for until it is
admitted, and the job admitted during a load meets reads of 3,000 cycles,
which keep the load running until it is admitted.

=============  ============================================================================
Test           Checks
=============  ============================================================================
reload         Bank 1 reloaded 12 times with plain and reversed codewords, while rings
               2 and 3 run on bank 0 and rings 0 and 1 pick a bank at random. Every
               second load fails by CRC, data ID, length, SLVERR or replay after a
               good load: CB_CMD, BANK_STATUS, the load and E2E sources, and
               0x41 for a job on that bank afterwards. A job admitted while a load is
               queued gets 0x41. Single flips in a data bit and a check bit with one job
               reading each: ECC_CORR, ECC_LAST, source 10 and the record equal to its
               quiet run. A single flip in bank 0 under traffic. A double flip in bank 1
               read by one job: 0x42 for that job only, ECC_UNCORR, ECC_LAST, source 11,
               bank 1 INVALID, 0x41 for the next job, VALID after a reload. Every
               record against the model and against the quiet run of its scene and
               content, and records of each ring written in ring order
selftest       Known answer, then passes at a 20,000-cycle interval while all rings run
               (one pass per expiry, no overrun). Another block of the same shape must
               give another signature. Mismatch and skip (corrupted CRC) in classes 0,
               1 and 2: ST counters, ST_STATUS, ST_LAST_SIG, sources 18 and 19, the
               fault pair, SAFE_STATUS, IRQ_STATUS.error and ``irq_error_o``, and the
               engine reset after class 2. Skip for a wrong CRC, data ID, length and
               SLVERR (fault code in ST_STATUS, FAULT_FIRST naming stream 9), for Kb
               above N (0x31 and the configuration reject source) and for a double flip
               in the self-test bank (0x42, bank INVALID). A load of the self-test bank
               behind a busy self-test, a self-test triggered during a reload of its
               bank (pending, overrun on a second trigger) and the timer running
               through six reloads (DR7): no mismatch, no skip, the rings unaffected.
               Pending on an INVALID bank: no read of the object, the rings run, a
               setup write is refused (PROG_ERROR[5], source 20), CANCEL withdraws it,
               and a new trigger runs after the load. A busy self-test dropped by the
               engine reset with no outcome, a trigger during an engine reset kept
               pending and run after it, and a pending self-test held in the safe
               state with two more triggers counted as overruns. Overrun at a 500-cycle
               interval: passes and overruns add up to the expiries. Records of every
               ring in ring order throughout
throughput_st  The throughput run (2,000 jobs, reads of 100 to 400 cycles, write
               back-pressure) with the self-test on at 450,000 cycles on bank 0 with a
               known answer. The rate must be within 1% of the target, and at least one
               self-test must pass with none mismatched or skipped
=============  ============================================================================

The V results are from the run of ``.ci/run`` on 53d3d81, and the figures of
``throughput_st`` from the run on a2410bc, which has the same RTL (``make
test``). The signatures are those that ``dv/scripts/hd_fixed.py`` gives for
scene 0 of ``frame_BUILD.txt``, which ``selftest`` requires in ST_LAST_SIG.
All three tests also passed in the team simulator from X on ad62098 (see Team
simulator), where ``throughput_st`` gave 256.0817 and 512.5430 cycles per
record with one and two self-tests passed.

=============  ==============  ==============  ==========================================================
Test           Small           Large           Result
=============  ==============  ==============  ==========================================================
reload         V pass          V pass          Passes since the RTL clears the low-rank status bit
                                               of a record with a fault code (it was set for 0x42)
selftest       V pass          V pass          Signature 37684227 (small) and EAB40A3D (large),
                                               from the emulation
throughput_st  V pass          V pass          256.0818 and 512.5435 cycles per record with the
                                               self-test on, against limits of 258.56 and 517.12.
                                               One (small) and two (large) self-tests passed
=============  ==============  ==============  ==========================================================

Cross-unit review tests
-----------------------

These tests come from a review of the places where units meet at the top
level, and live in ``dv/tb/hd_tb_tests_review.svh``. Before this RTL, in the
team simulator at seed 1, ``review_cb_drain`` and ``review_crc_clear`` passed
on the small build on the RTL of fc8a87a, and ``review_stray_clear`` passed on
both builds on the RTL before the fixes of the review.
``review_safe_accept``, ``review_bus_bound`` and ``review_desc_drop`` ran at
seed 1 on the RTL of 781b6f6, in the team simulator also four-state from X.
The first two also passed in Verilator on the small build (``make
test/NAME-small``). On a copy whose AXI read or write engine issues in the
cycle of the enter condition, ``review_safe_accept`` fails, while
``safe_entry_read`` and ``safe_entry_write`` passed on that copy before their
sweeps, because their bus was quiet apart from the held transfer.
``review_bus_bound`` fails on a copy whose timeout compare fires at the bound
itself, which ``bus_timeout`` passes. ``review_desc_drop`` fails on a copy
whose ring marks a dropped read one cycle early.

==================  ==============================================================  ============  ============
Test                Checks                                                          Small         Large
==================  ==============================================================  ============  ============
review_cb_drain     A codebook load started while an engine reset drains (a         V pass,       V pass,
                    descriptor read held for 3,000 cycles keeps it draining) is     S pass        S pass
                    dropped without reading its object, its bank reads INVALID
                    afterwards, and a job that names the bank gets the
                    bank-invalid code
review_stray_clear  An R beat and then a B response with nothing outstanding, each  V pass,       V pass,
                    on the bus in the cycle of the engine clear, raise the stray    S pass        S pass
                    AXI beat source
review_crc_clear    A descriptor whose CRC fails on its last beat, with an engine   V pass,       V pass,
                    reset written as that beat arrives: the fault pair leaves idle  S pass        S pass
                    within 32 cycles of the beat and the E2E CRC source is set.
                    After the recovery the descriptor is read again and its job
                    gets code 0x11
review_safe_accept  The safe state requested while an AR, and then an AW, waits     V pass,       S pass
                    for ready with more requests queued behind it, and ready        S pass
                    returned at eight delays that step the handshake across the
                    cycle before the safe state, the one in which it must issue
                    nothing more. The sweep must meet that cycle once. No
                    ``ar_valid`` or ``aw_valid`` rises in the safe state, and
                    the checks of ``safe_entry_read`` follow each step
review_bus_bound    A lone descriptor read with a fixed 1,000-cycle latency, and    V pass,       S pass
                    a lone record write whose B is released 1,000 cycles after its  S pass
                    AW rises, each timed once at the reset BUS_TIMEOUT from the
                    first cycle of the valid (cycle 1) to the last R beat or the B
                    response. Run again at BUS_TIMEOUT equal to that length the
                    source does not fire, and at one less it fires. The length
                    must repeat in every run
review_desc_drop    A descriptor read of ring 0 dropped by a DESC_CONS write of     S pass        S pass
                    the same index, with every beat after the write or with only
                    its header before it. SLVERR on a dropped beat raises the AXI
                    read error source alone, a header with a wrong data ID checked
                    before the write raises the data ID source, and a CRC fault in
                    the dropped beats raises nothing. The stream status is
                    unchanged and the ring reads the descriptor again. Then the
                    write is swept across a header beat with a wrong data ID
                    under a fixed latency. A pready two or more cycles after the
                    header beat leaves the source raised, one cycle or less leaves
                    it clear, and the sweep must meet both distances
==================  ==============================================================  ============  ============

Control-plane tests
-------------------

These tests drive the registers, rings, credits, resets, safety unit, alive
monitor and self-test timer, and live in ``dv/tb/hd_tb_tests_ctrl.svh``. Each
of them also checks that ``pready`` and every AXI valid and ready stay low
while ``rst_ni`` is asserted and in the two cycles of its synchronized
release. The gate-level test runs them on the netlist as well (see Gate-level
test). Before this RTL, every one of them passed in the team simulator from X
and on the small build's netlist, both on ad62098.

===================  ==============================================================  ============  ============
Test                 Checks                                                          Small         Large
===================  ==============================================================  ============  ============
ctrl_regs            Writes with a partial ``pstrb`` to every register group. The    V pass,       V pass,
                     global, stream and ring registers merge the strobe, and a       S pass        S pass
                     write with no strobe bit set leaves them as they were. The
                     safety, alive, calibration and self-test registers take the
                     whole word whatever the strobe holds
ctrl_safety          A disabled source of class 2 sets its ALIVE_STATUS bit and      V pass,       V pass,
                     poisons the ring that POISON_RINGS names (0x51), but moves      S pass        S pass
                     neither the fault pair, IRQ_STATUS.error, ``irq_error_o`` nor
                     the safe state. Class 3 acts as class 2. A bit kept set
                     through an engine reset does not enter the safe state again,
                     and raising its class to 2 does. FAULT_FIRST for two sources
                     in one cycle, after a later source, a partial and a full
                     clear. Clears of FAULT_STATUS and IRQ_STATUS.error against an
                     alive stall swept across the write. The own alive counter
                     steps throughout
ctrl_alive           On every source: an expiry WIN_MAX + 1 cycles after the last    V pass,       V pass,
                     strobe, timed on the fault pair against a stall, also with      S pass        S pass
                     WIN_MAX widened during the interval, strobes exactly at
                     WIN_MIN with the count wrapping in steps of 3, an early repeat
                     (stall and early), an early jump, and a first strobe after
                     enable that arms without a check. A disabled source never
                     expires, and a new increment applies to the running interval.
                     The first own strobe 1,000 to 1,004 cycles after the release
                     of ``rst_ni``, and an OWN_ALIVE period of 300 that applies at
                     once
ctrl_timer           With admission off, setting ST_CTRL.ENABLE starts the count,    V pass,       V pass,
                     and the timer expires every ST_INTERVAL cycles (PENDING after   S pass        S pass
                     the first expiry, ST_OVERRUN 1 after the second, each read 10
                     cycles either side). An ST_INTERVAL write restarts the count,
                     clearing ENABLE stops it, and TRIGGER without ENABLE meets the
                     pending self-test as an overrun. TRIGGER and CANCEL read 0.
                     CANCEL with TRIGGER in one write withdraws the pending
                     self-test with no outcome counted, a write clears ST_OVERRUN,
                     and a setup write is taken once nothing is pending
ctrl_rings           With admission off, no descriptor is read at DESC_PROD 0, one   V pass,       V pass,
                     at DESC_PROD 1 and two with five published, as                  S pass        S pass
                     RING_STATUS[7:4] shows, and five jobs read five descriptors. A
                     ring of two entries crosses the index wrap and a ring of four
                     the counter wrap. Index 0 on a full completion ring of two
                     entries is neither admitted nor written until the host
                     consumes. REC_COUNTER and RING_STATUS at the end, and CPL_PROD
                     never passes a record that is not written with OKAY
ctrl_retry           One write error at RETRY 1 is mended by a second write, and     V pass,       V pass,
                     the ring runs on. Two errors at RETRY 1, one at RETRY 0 and     S pass        S pass
                     four at RETRY 3 stop the ring: RING_STATUS.STOPPED, the record
                     retries and AXI write sources, CPL_PROD at the failed record,
                     RETRY + 1 writes of it, no later record and no write to the
                     slot of a job behind it. The job right behind the failed
                     record is published after the first failed write and, where
                     retries remain, admitted while W is held, so that its record
                     is ready while the ring is stopped. No AW to its slot starts
                     after the last failed response, and it is written again after
                     the recovery, which leaves the ring enabled and not stopped.
                     Then ``rst_ni`` with writes open and reads outstanding, and
                     recovery
ctrl_credit          Snapshot fetch times against the last snapshot beat of earlier  V pass,       V pass,
                     jobs. At CREDIT 1 a fetch starts only after the last beat of    S pass        S pass
                     the job before, and a fetch delay of 3,000 cycles keeps at
                     least that distance. With CREDIT lowered from its reset value
                     to 1 while jobs are in flight, no fetch that starts 200 cycles
                     after the write overlaps an earlier job. The overlap at the
                     reset credit is printed
ctrl_engreset        An engine reset with ring 3 stopped by a write error, rings 1   V pass,       V pass,
                     and 2 done, and a ring 0 job holding bank 1 under 3,000-cycle   S pass        S pass
                     reads with a load of bank 1 queued behind it. CTRL.ENG_RESET
                     and STATUS.RESET_BUSY while it runs. Afterwards the queued
                     load is dropped without reading its object and bank 1 is
                     INVALID, and every stream STATUS, DESC_CONS, CPL_PROD, ENABLE
                     and STOPPED are cleared. PRIORITY, RING_SIZE, REC_COUNTER,
                     PROG_ERROR, FAULT_STATUS, ECC_CORR and every other setting are
                     kept
ctrl_watchdog        At WATCHDOG 600, a job whose descriptor is read at the usual    V pass,       V pass,
                     latency and whose snapshot read is answered after 30,000        S pass        S pass
                     cycles raises the stage watchdog source and SAFE_STATUS[1],
                     with the snapshot read issued and still outstanding at the
                     trip. Once cleared, the source does not fire again in the same
                     hang, and no own alive strobe comes in 2,000 cycles. The job
                     finishes when the read is answered. The same again with the
                     descriptor read held, where no snapshot read is issued before
                     the trip
ctrl_watchdog_write  As ``ctrl_watchdog``, with AWREADY held low so that the job's   V pass,       V pass,
                     record write waits                                              S pass        S pass
ctrl_st_admit        With CREDIT 1, a checked descriptor on every ring and a         V pass,       V pass,
                     pending self-test, the first snapshot read after CTRL.ENABLE    S pass        S pass
                     is set is the self-test's (AXI ID 9). With every ring poisoned
                     by an alive stall (POISON_RINGS F) a triggered self-test still
                     runs and is not skipped, while a ring job gets 0x51
===================  ==============================================================  ============  ============

Contention tests
----------------

These tests make two requests meet on one register, ring, bank or stream, and
check the outcome given in the Contention section of the interface
specification. They live in ``dv/tb/hd_tb_tests_meet.svh``. A sweep moves
one request by one cycle per trial, and the outcome must change exactly once
in the sweep, with trials on both sides of the change.

Before this RTL, at seed 1 in the team simulator, every test then written
passed on both builds except ``meet_alive``, ``meet_engreset`` and
``meet_ringsize``, for which the RTL was then fixed. ``meet_ringsize`` passed
on the RTL of d2489e7 on both builds. On the RTL of 58ac3b5, four-state from X
on both builds, ``meet_timer`` passed and ``meet_watchdog`` and
``meet_descbase`` failed, because that RTL had neither the DESC_BASE refusal
nor the registered watchdog trip that the specification now states.

Every register access that a test places on a given clock edge goes through
the placed access of the testbench's APB host, which fails the test when the
setup phase does not begin on that edge, so that an access held up by another
one cannot move a sweep unnoticed. Besides the test itself, only the record
consumer of the testbench uses the bus in these tests. It is off in every test
that places an access, and ``meet_watchdog`` pauses it before its placed
writes. The rows of ``meet_timer``, ``meet_rw1c``, ``meet_reset_access``,
``meet_engreset_safe`` and ``meet_stop_sweep``, whose accesses now go through
it, give seed 1 on the RTL of 781b6f6. These five tests also passed four-state
from X in the team simulator on both builds.

==================  ==============================================================  ============  ============
Test                Checks                                                          Small         Large
==================  ==============================================================  ============  ============
meet_timer          Writes placed on the expiry cycle of the self-test timer and    V pass,       V pass,
                    one or two cycles either side: ENABLE cleared, ST_INTERVAL, an  S pass        S pass
                    ST_OVERRUN clear, an ST_SHAPE write, CANCEL and TRIGGER.
                    PENDING, ST_OVERRUN, ST_SHAPE and PROG_ERROR[5] as the table
                    gives them, and the skip code of the admitted self-test (0x35
                    for the old shape, 0x31 for the new) shows which shape it
                    took. CANCEL and TRIGGER again with ENABLE kept set, so that
                    the timer runs on: CANCEL withdraws the pending self-test
                    before the expiry, or the one that the expiry met after it,
                    and TRIGGER gives one pending self-test and ST_OVERRUN 1 on
                    every side. The next expiry then finds a pending self-test.
                    The count runs on through an engine reset, which keeps a
                    pending self-test. Two expiries inside an engine reset held by
                    a 5,000-cycle codebook read make a self-test pending and add
                    one to ST_OVERRUN, and the clear keeps the pending self-test,
                    ST_OVERRUN, ST_INTERVAL and the timer's phase
meet_rw1c           Clears swept against a new event on the same bit: IRQ_STATUS    V pass,       V pass,
                    done bit 0 against the completion of a held record write, and   S pass        S pass
                    FAULT_STATUS and ALIVE_STATUS against an alive stall. Every
                    event sets the bit, ``irq_done_o`` falls only when the bit is
                    cleared, and a clear of one register leaves the bit of the
                    other set
meet_alive          On every source at WIN_MAX 100, a strobe at WIN_MAX passes and  V pass,       V pass,
                    a repeated count at WIN_MAX + 1 gives the expiry alone. The     S pass        S pass
                    next strobe arms without a check, and a repeat after it is a
                    stall. FAULT_STATUS holds the stall and expiry sources
meet_reset_access   A write of RETRY, IRQ_ENABLE or ST_EXP_SIG, and a read of ID,   V pass,       V pass,
                    started in each of the first five cycles after the release of   S pass        S pass
                    ``rst_ni``. Each completes without ``pslverr``, the written
                    value reads back, and ID reads its reset value
meet_rr             Four rings of equal priority, each with a checked descriptor,   V pass,       V pass,
                    released together by CTRL.ENABLE after ring 2 or ring 0 was     S pass        S pass
                    admitted last. Records follow in round-robin order from the
                    ring after it. A RING_CTRL write of PRIORITY 0 to ring 3
                    before admission opens leaves the order, and one of PRIORITY 7
                    to ring 1 puts ring 1 first, followed by rings 2, 3 and 0
meet_engreset       In the drain of an engine reset, held by a 3,000-cycle read: a  V pass,       V pass,
                    CB_CMD START of bank 1, which makes the bank INVALID and is     S pass        S pass
                    dropped without a read, DESC_CONS, RING_SIZE and REC_COUNTER
                    of a disabled idle ring, which are taken (CPL_PROD follows
                    DESC_CONS), and DESC_CONS of a busy ring, which is refused
                    (PROG_ERROR[0]). At the end the ring positions are cleared and
                    RING_SIZE and REC_COUNTER kept. A load that is reading its
                    object when the engine reset is written is dropped and leaves
                    bank 1 INVALID. Bank 1 is then reloaded and used by one job
                    per ring, with no stray AXI beat source
meet_engreset_safe  A class-2 alive stall swept across the end of an engine reset   V pass,       V pass,
                    of an idle engine, from 16 cycles before the first STATUS read  S pass        S pass
                    that shows IN_SERVICE to 8 cycles after it. The stall bit is
                    set in every trial, and the safe state remains after the
                    engine reset only for the later stalls
meet_stop           A RING_CTRL write that sets ENABLE on a ring stopped at RETRY   V pass,       V pass,
                    0 is refused: ``pslverr``, ENABLE and PRIORITY unchanged,       S pass        S pass
                    STOPPED kept, PROG_ERROR[1] and the programming error source.
                    A write that clears ENABLE is taken with its PRIORITY. The
                    DESC_CONS write of the recovery clears STOPPED so that the
                    ring can be enabled, and the engine reset clears it as well
meet_stop_sweep     A RING_CTRL write of ENABLE with PRIORITY 5 swept across the    V pass,       V pass,
                    failed record write that stops ring 1 at RETRY 0. The ring      S pass        S pass
                    ends stopped and disabled in every trial. A refused write
                    leaves PRIORITY 0 and sets PROG_ERROR[1], and a taken write
                    sets PRIORITY 5 and leaves PROG_ERROR clear
meet_ringsize       RING_SIZE of a disabled idle ring is refused with two           V pass,       V pass,
                    descriptors prefetched (PROG_ERROR[0]) and with a descriptor    S pass        S pass
                    read outstanding, and is taken once a DESC_CONS write has
                    dropped them and the dropped read has landed. The recovery's
                    writes made with a descriptor read out, which lands after the
                    RESYNC and before the ring reads the same slot again: no E2E
                    source and a good record
meet_cal            While a job holds calibration set 0, writes to the undefined    V pass,       V pass,
                    address above the last coefficient of sets 0 and 1 complete     S pass        S pass
                    with ``pslverr`` and leave PROG_ERROR and the programming
                    error source clear. A write to a coefficient of set 0 is
                    refused with PROG_ERROR[6]
meet_retry          RETRY lowered from 3 while every write of a record fails: to 1  V pass,       V pass,
                    after two writes, to 0 after one and to 1 after three. The      S pass        S pass
                    ring stops at the write that was in flight, with the record
                    retries source, and the record is not written again
meet_skip_limit     The snapshot stream of ring 0 at gap window 4 with CRC          V pass,       V pass,
                    failures. SKIP_LIMIT lowered to 2 at a skip count of 2 raises   S pass        S pass
                    nothing, and the next job commits. Lowered to 2 below a count
                    of 3, the count is kept with no resync source until the next
                    header beat, which caps it and raises the resync source, and
                    that job commits
meet_watchdog       A read held for 20,000 cycles raises nothing in 3,000 cycles    V pass,       V pass,
                    at the reset WATCHDOG bound. WATCHDOG lowered to 1,000 must     S pass        S pass
                    trip the stage in the cycle of the write's ``pready``, so
                    ``irq_error_o`` rises two cycles after it, as it does after a
                    refused RING_SIZE write. The stage watchdog source and
                    SAFE_STATUS[1] are then set, and once cleared the source does
                    not fire again in the same hang
meet_st_engreset    ST_EXP_SIG written during an engine reset. With the self-test   V pass,       V pass,
                    BUSY the write in the drain is refused (PROG_ERROR[5]), the     S pass        S pass
                    engine reset drops the self-test, and a write after it is
                    taken. With the self-test PENDING and admission off, writes in
                    the drain and after it are refused, the pending self-test is
                    kept, and a write after CANCEL is taken
meet_admit          A CB_CMD START of bank 1, a calibration write and a             V pass,       V pass,
                    POISON_RINGS write, each swept across the admission of a ring   S pass        S pass
                    0 job from 10 cycles before its descriptor lands to 29 cycles
                    after. The job holds the bank or gets 0x41, makes the write
                    refused or not, and is poisoned or not. The three boundaries
                    must lie at the distances that the write lengths and the table
                    give: a job admitted in the cycle of ``pready`` takes the new
                    POISON_RINGS and still holds a bank that START names, and one
                    admitted in the first cycle of the access phase refuses the
                    calibration write
meet_rank_copy      RANK_FLOOR written to all ones after a ring 0 job is admitted   V pass,       V pass,
                    and before a ring 1 job is. The first record equals the         S pass        S pass
                    model's with the old floor, and the second has rank 0, no
                    peaks and the low-rank flag
meet_desc_prod      Two DESC_PROD writes with admission off, the second set up 1    V pass,       V pass,
                    to 14 cycles after the ``pready`` of the first, which starts a  S pass        S pass
                    prefetch. Exactly two descriptor slots are read, the first at
                    the slot of DESC_CONS, and RING_STATUS shows two prefetched
meet_resync         RESYNC of the ring 0 snapshot stream swept from 8 cycles        V pass,       V pass,
                    before to 23 cycles after the arrival of a replayed snapshot    S pass        S pass
                    object. When the stream's reference-valid flag shows that the
                    header was checked before the RESYNC the job keeps code 0x22,
                    and otherwise it commits with a good record. The next object
                    passes in both cases
meet_stream_pair    Two descriptors of ring 0 read back to back, with the second    V pass,       V pass,
                    header in the cycle after the first object's last beat, as the  S pass        S pass
                    R channel must show: both good, a good one and a replay (0x12
                    for the second), and a CRC failure (0x11) and a good one
meet_descbase       DESC_BASE_LO and DESC_BASE_HI writes to ring 0 while it is      V pass,       V pass,
                    enabled and idle, while its descriptor request is accepted      S pass        S pass
                    from two cycles before to two cycles after the write's
                    ``pready`` (with the ring enabled, or disabled while ARVALID
                    waits), and while it is disabled with a read outstanding. Each
                    is refused: ``pslverr``, the value kept, PROG_ERROR[0] and the
                    programming error source, whose ``irq_error_o`` rises two
                    cycles after ``pready``. Every descriptor of these cases is
                    read from the old base and admitted as read. With the ring
                    disabled, one descriptor prefetched and nothing outstanding,
                    both writes are taken, the prefetched descriptor runs, and the
                    next two are read from the new base while their slots at the
                    old base fail the CRC
==================  ==============================================================  ============  ============

Safety and bus tests
--------------------

The protocol checker ``dv/tb/hd_tb_axi_check.sv`` watches the AXI port in
every top-level test. Its assertions require that AR, AW and each W beat keep
their valid and payload until accepted, and it pairs every accepted AW with a
W burst of exactly its length ending in ``w_last``. While a test holds the
engine in the safe state, it also requires that no address is newly presented
(``ar_valid`` or ``aw_valid`` rising, or staying high after a handshake) and
that ``r_ready`` and ``b_ready`` are high while reads or writes are
outstanding. The safe state is visible at the ports only through the fault
pair, so the checker takes it to begin in the cycle before the pair first
leaves idle after the test raised a class-2 source. The specification enters
the safe state in the cycle after the event and moves the pair two cycles
after it. When the class of a status bit that is already set is raised to 2,
the safe state and the pair begin in the same cycle, so the checker would
start one cycle early and could report an address that rose legally in the
cycle of the enter condition. No test enters the safe state that way. The
watch ends when the test writes CTRL.ENG_RESET or asserts
``rst_ni``. The checker was seen to fail on a trial run in which the
source was left at class 1, so that the engine kept fetching while watched.
Every top-level test ran with the checker in the run of ``.ci/run`` on
53d3d81 and passed.

The tests live in ``dv/tb/hd_tb_tests_release.svh``. The memory model holds
a read response, the write responses, ``ar_ready``, ``aw_ready`` or
``w_ready`` on request. For the safe-entry tests it also holds one chosen AR,
AW or W beat for a set number of cycles of its valid, or sends one chosen R
beat or B that many idle cycles late. When the tests were written, on the RTL
of 58ac3b5, ``bus_timeout`` and ``own_alive_hang`` failed, because that RTL
had no BUS_TIMEOUT register and no source 21 and kept the own counter held
after the hung stage moved again. The results of ``safe_entry_write`` and
``safe_entry_read`` in the table are of seed 1 on the RTL of 781b6f6 with the
sweeps, V from the coverage build of ``make test``.

The ``ecc_drain`` test assumes that a job already past admission runs on
through the drain of an engine reset, because the specification stops only
admission, bus requests and record starts until the clear. A read made on the
clock edge of the engine-reset write's ``pready`` or earlier was made before
the engine reset began, so its whole outcome must be in place by the first
access after STATUS shows the engine in service. A later read may be made in
the drain or removed by the clear, and the two cannot be told apart at the
ports, so such a trial must show either the whole outcome or none of it. The
row of ``ecc_drain`` gives seed 1 on the RTL of 781b6f6, where it also passed
at seeds 2 and 3 and four-state from X in the team simulator on both builds.

=================  ==============================================================  ============  ============
Test               Checks                                                          Small         Large
=================  ==============================================================  ============  ============
safe_entry_write   One job on ring 0 with fixed bus timing (every ready high,      V pass,       V pass,
                   reads of 200 cycles), its DESC_PROD write set up at a planned   S pass        S pass
                   edge. A calibration run gives the cycle of every bus event
                   after that edge. Each later run holds one transfer of the
                   record write (the AW or one W beat for 4 cycles of valid, or B
                   for 4 idle cycles after the last W beat) and must repeat every
                   event that comes before its window. A window runs from the
                   cycle the held valid rises, or for B the cycle after the last
                   W beat, to the cycle after its handshake, and there is one run
                   for each of its cycles (36 small, 24 large). An alive stall at
                   class 2 is strobed 3 cycles before the cycle chosen as the
                   first of the safe state, and the fault pair must leave idle in
                   the cycle after it. From that cycle no ``ar_valid`` or
                   ``aw_valid`` may rise, and ``r_ready`` and ``b_ready`` must be
                   high. The held transfer completes on time. The record lands
                   when its AW rose before the safe state, and otherwise no write
                   is accepted. In the run whose safe state begins in the cycle
                   the AW would rise, the AW must not rise, so that run rests on
                   the timing that the other runs of the window confirm.
                   Descriptors are published in the safe state and none is
                   fetched, and 3,000 cycles later nothing is outstanding, no
                   valid is high and no W burst lacks its AW. An engine reset
                   leaves the safe state, and the recovery gives one good record
                   per job
safe_entry_read    As ``safe_entry_write``, with the windows of the job's reads:   V pass,       V pass,
                   its descriptor AR held for 4 cycles of valid, and the wait for  S pass        S pass
                   each descriptor beat after the first and for beats 1 and 8 (or
                   the last but one) of the first snapshot burst, each beat sent
                   4 idle cycles late (36 runs small, 24 large)
bus_timeout        BUS_TIMEOUT reads 10000 after reset, takes 2,000 and refuses 0  V pass,       V pass,
                   with ``pslverr`` and no PROG_ERROR bit. At 2,000 the memory     S pass        S pass
                   model holds in turn a descriptor read response while the other
                   rings run, every B response while reads go on, ``ar_ready``,
                   ``aw_ready`` and ``w_ready``. Each time the fault pair leaves
                   idle more than 2,000 and at most 2,032 cycles after the held
                   transaction started, FAULT_STATUS and FAULT_FIRST show source
                   21, the own counter steps exactly every OWN_ALIVE cycles
                   (500), and once cleared the source does not fire again for the
                   same transaction. With ``w_ready`` held for good, STATUS
                   shows the engine reset still busy after 3,000 cycles, and
                   ``rst_ni``, reprogramming and recovery give one good record
                   per job with BUS_TIMEOUT back at its reset value
own_alive_hang     OWN_ALIVE 500 and WATCHDOG 3,000, one descriptor read held and  V pass,       V pass,
                   nothing else on the bus. The own counter steps every 500        S pass        S pass
                   cycles until the stage trips (WATCHDOG + 1 cycles after the
                   last handshake) and not from 16 cycles after it. SAFE_STATUS
                   reads 2 and the stage watchdog source is set. Once the read
                   is released, the next step comes 500 to 516 cycles after the
                   first R beat with the held value plus one, later steps every
                   500 cycles, SAFE_STATUS[1] clears and the job's record is good
ecc_drain          A single flip and then a double flip in codeword 1 of bank 0,   V pass,       V pass,
                   read by a job whose match pass falls in an engine reset held    S pass        S pass
                   open by a 4,000-cycle descriptor read: ECC_CORR or ECC_UNCORR
                   reads 1, ECC_LAST names the word, the ECC source is set, no
                   record is written in the drain, and the double flip leaves
                   bank 0 INVALID. With fixed bus timing, bisection on the edge
                   of a flip finds the edge on which a repeated job reads its
                   middle codeword. The engine-reset write is then placed with
                   its ``pready`` on every edge from 12 before that read to 8
                   after it, once with a single and once with a double flip. From
                   the edge of the read on, ECC_CORR or ECC_UNCORR reads 1,
                   ECC_LAST names the word, the corrected or uncorrectable source
                   is set, a double flip leaves bank 0 INVALID, the first access
                   after IN_SERVICE returns already sees the count or the bank
                   state, and no record is written. Before that edge a trial
                   shows all of this or none of it, and once a placement counts
                   the read every later one does. With the RTL hunks of e3e1522
                   reverted in a copy, the test fails for ``pready`` on the edge
                   of the read and on the edge after it, on both builds in the
                   team simulator
=================  ==============================================================  ============  ============

Random test
-----------

``random`` places 300 jobs (``+JOBS``) on the four rings in rounds of 25, all
drawn from the seed. Each round draws the read latency (a minimum of 60 to 150
cycles and a spread of up to 500), the AR, AW and W ready rates, the B delay,
the gap window of every descriptor and snapshot stream (1, or 2 to 4), the
admission credit (2 to 6) and fetch delay (up to 64 cycles), and the ring
priorities. The skip limit (3 to 16) and the ring sizes (4 to 32 entries) are
drawn once.

A job is a scene of the build's case file on a VALID bank (40%), a random
shape inside every limit (35%) or at the limits (7%), a shape that breaks one
rule (8%: Kb above N, the slot capacity, L x S, S, a field range or the
snapshot alignment), or a shape on a bank that is INVALID or above the bank
count (10%). Each descriptor and each snapshot block carries a bad CRC, data
ID or length, or an SLVERR or DECERR on a random beat, with a chance of 8%.
Counters run in order, jump ahead inside or beyond the gap window, repeat, go
back, or swap with the next object of the stream. 6% of the records are
answered with SLVERR one to three times.

While the traffic runs, one to three of these events take place in each
round:

* a reload of bank 1, good or failing on CRC, data ID, length or SLVERR, with
  a second START refused half the time. New jobs stay off bank 1, and every
  job on bank 1 is admitted before the load starts,
* an alive fault (stall, jump, early strobe or expiry, after strobes inside
  the window and one exactly at its maximum) on a source whose POISON_RINGS
  field names one or two rings. One to three jobs per poisoned ring are
  placed and admitted before the host clears ALIVE_STATUS,
* a refused write of RING_SIZE, DESC_CONS or REC_COUNTER of an enabled ring,
  or of a calibration coefficient of set 0 right after a job that uses it is
  admitted, followed by a write to set 1 that must be taken,
* new ring priorities,
* admission of one ring stopped by clearing its ENABLE, until the ring is
  idle or for a random time, with a new credit meanwhile.

In one round drawn from the seed, one ring gets SKIP_LIMIT + 2 failing jobs in
a row, each with a snapshot CRC fault or, a third of the time, a shape that
breaks a rule and is poisoned at admission, and then a clean job. A run
therefore normally holds a skip count at its limit while objects of the stream
fail.

One or two engine resets and one ``rst_ni`` fall in rounds drawn from the
seed, under traffic. Before half of them a record is answered with SLVERR
three times and the next record of its ring lands first (DR5). The host then
recovers every ring by the forward scan.

The model predicts the fault code of every job from the validation rules, the
state at admission (alive poisoning and bank state) and one model per stream
of the reference counter, the valid flag, the skip count and the jobs
poisoned before their snapshot read, by the rules of the stream checks. After
a reset it clears the stream models and predicts every job from the resume
index again, taking into account read errors that the memory model has
already answered. A record written before the reset must be written again
and equal the first, unless the prediction has changed.

A safety manager reads and clears FAULT_STATUS whenever the pair shows a
fault, so that the pair is idle again before the next marked beat. Every
marked beat, alive fault and refused write must see the pair at fault within
32 cycles. The own alive strobe must come every 1,000 cycles and step the
count by one, except across ``rst_ni``. The records of a ring must be issued
in slot order, and a slot is written again only after an error response.

At the end of each round the test waits for every record and checks that
every job has exactly one record with the predicted fault code, and that the
sources read by the safety manager include every source the round must raise
and none that it cannot raise. A counter fault behind another fault of the
same object must raise its source, unless the object failed on an AXI error
of its header beat, and the header beat of such an object is marked for the
32-cycle check. The resync source is due only from the object or skipped job
that brings a skip count to SKIP_LIMIT, and an object that fails while the
count is already at the limit must not raise it again. The safety manager
clears every source it reads, so the number of its reads that find the resync
source set may not exceed the number of raises due in the round. The test then
checks PROG_ERROR, IRQ_STATUS and the interrupt pins, STATUS, SAFE_STATUS,
BANK_STATUS, ECC_CORR, ECC_UNCORR, ALIVE_STATUS, DESC_CONS, RING_STATUS, and
the reference, valid flag and skip count of each descriptor and snapshot
stream. The skip count does not yet hold the jobs poisoned before their
snapshot read. Clean scene jobs are checked against the model's exponent and
rank, every clean run of a scene on the same bank content must give the same
record, and a scene that ran on both bank contents must mirror its peaks. Other clean jobs are checked for rank, low-rank flag, peak
order, edge flags and zero entries.

The test was run at seeds 1 to 5 on both builds in Verilator
(``SEED=n dv/run.sh random BUILD``) on the RTL with the 24-bit QR word and the
registered alive inputs, and at seeds 6 to 30 as well, and at seed 1 on both
builds in the team simulator from a random start state and from X. Every run
passed. The
table gives the simulation time of one run, without the model build, on a
loaded machine.

=======  ===============  ===============  =============================
Build    Seeds            Result           Simulation time per seed
=======  ===============  ===============  =============================
small    1 to 5           V pass           5 to 7 s
large    1 to 5           V pass           14 to 18 s
=======  ===============  ===============  =============================

``random_full`` runs the same rounds with 200 jobs (``+JOBS``) and adds what
``random`` leaves out. RETRY (1 to 3) and the self-test interval are drawn
once. Half the seeds take an interval of 600 to 1,500 cycles, near the
self-test's own latency, so that expiries also meet a pending or busy
self-test, and the others take 1,500 to 8,000 cycles. Failing record writes
end in SLVERR or DECERR at random. An object with a bad data ID or length also
fails its CRC a third of the time, and an object with a bad CRC, data ID or
length also gets an AXI error on a random beat a quarter of the time. The
job's record must carry the code of the first check in the specified order,
and the data ID or length source must still fire unless the AXI error came on
the header beat. The self-test runs scene 0 of the case file on bank 0, and
its signature comes from the emulation and is checked on the first run, as in
``selftest``. The timer runs through every round and stops only around the
events below and at the end of the round, where the test waits for the
self-test in flight. Every expiry must end as a pass or an overrun, within one
per timer span and one per reset, no mismatch or skip may be counted,
ST_LAST_SIG must equal the signature, and no record may be written for a
self-test.

Three events join the draw, and each also runs in one round drawn from the
seed:

* a single flip of a data or check bit in the first word of one codeword of
  bank 0 or 1, made while the engine is idle, followed by traffic with at
  least one clean job on that bank and one job on that bank with a snapshot
  CRC fault. ECC_CORR must count exactly one read for every clean job and
  every passing self-test that scores the codeword, and none for a job whose
  fault code is set before the match engine. ECC_UNCORR must stay zero and
  ECC_LAST must name the word,
* a double flip in one sample of a bank 1 word. Two jobs of one ring on bank
  1 are checked before admission opens, so both are admitted before the
  first reaches the match engine. The first scores the codeword. The second
  scores it, stops short of it, or fails its snapshot CRC and reads no
  codeword. Half the time a single flip is also made in a later codeword
  that the first job scores. Exactly the jobs that score the double flip get
  code 0x42 and ECC_UNCORR counts them. ECC_CORR counts each of them that
  scores the later codeword, because a job that meets an uncorrectable word
  still reads every codeword it names. ECC_LAST names the last of the
  flipped words read, and bank 1 reads INVALID. A later job on bank 1 gets
  0x41, bank 1 is reloaded while the traffic runs on bank 0, and a job on
  bank 1 follows the reload,
* a record answered with an error on each of its RETRY + 1 writes, with up to
  two clean jobs behind it on its ring and slow write responses half the time,
  while the other rings run on. The ring must show STOPPED with ENABLE clear
  and CPL_PROD at that record, and then IDLE. The host scan must resume at
  that record. The host sets DESC_CONS, REC_COUNTER and CPL_HOST_CONS, resyncs
  both streams and enables the ring, and every job from that record on must
  end with exactly one good record.

=======  ===============  ===============  =============================
Build    Seeds            Result           Run time per seed
=======  ===============  ===============  =============================
small    1 to 8           S pass           18 to 33 s
large    1 to 5           S pass           46 to 61 s
=======  ===============  ===============  =============================

These runs were made in the team simulator from a random start state (``SEED=n
dv/run.sh random_full BUILD`` with the simulator command of ``make
test-random-start``) on the revision before the exact resync and
ECC counts, and their times include the compile. ``random`` passed at the same
time at seeds 1 and 2 (small) and 1 (large).

The present testbench predicts a single outcome for an object that fails while
its skip count is at SKIP_LIMIT and for the ECC counts of poisoned jobs, and
adds the skip-limit burst. On an RTL before this one, both tests passed in the
team simulator from a random start state at seeds 1 to 3 on the small build,
and at seeds 1 and 2 of ``random`` and 1 to 3 of ``random_full`` on the large
build, in 26 to 101 s per run with the compile. On this RTL both passed at
seed 1 on both builds in Verilator (``.ci/run`` on 53d3d81), and no other seed
was run. In 10 of the 11 team-simulator runs objects
failed while a skip count was held at its limit, and the resync source was
never seen more often than it was due. Each new check was shown to fail once,
on a scratch copy of the testbench with a wrong expectation.

Latency test
------------

``latency_pair`` measures the case in which a job waits longest behind
another. From idle, two scenes of the case file at the target sizes (N = 16,
Kb = 8, 32 snapshots, 256 codewords, counter checks on) are placed on rings 0
and 1 while CTRL.ENABLE is clear. Once both descriptors are prefetched, ENABLE
is set, so the two jobs are admitted back to back. The ring of priority 6 is
admitted before the ring of priority 2. Every snapshot read burst of the first
job is answered 400 cycles after its AR, and every burst of the second job
after 100 cycles, so the second job's block lands first but its record must
wait for the first job. AW and W are ready in 60% of the cycles.

The latency of a job runs from the R handshake of the last beat of its
snapshot block to the W handshake of the last beat of its record, both taken
from the bus. Each must be at most 3,000 cycles. The test also checks that the
first job's fetch starts first and that its record ends first. Three pairs run
with ring 0 first and three with the priorities swapped (``+PAIRS`` sets the
count), and the engine is idle (STATUS.IDLE, nothing outstanding on the bus)
before each pair. The records are checked against the model like those of
every other test.

The small build has no latency target, and it takes an admission credit of 5,
which adds 256 cycles to its latency, so the test is listed for the large build
only. On the small build it fails at once.

=================================  ==============  ===============  ================
RTL, simulator                     Pairs           First job        Second job
=================================  ==============  ===============  ================
24-bit QR, team simulator          6, seed 1       2,151 to 2,154   2,956 to 2,960
27-bit QR, team simulator          6, seed 1       2,213 to 2,222   3,018 to 3,023
27-bit QR and admission window     6, seed 1       2,213 to 2,222   2,952 to 2,956
Window reset 2,100                 6, seed 1       2,213 to 2,222   2,852 to 2,856
=================================  ==============  ===============  ================

The figures are in cycles. The team simulator ran from a random start state
(``make random-start/latency_pair-large``), the third row on the RTL of
c9d20e2, which is that of 53d3d81. With the 27-bit QR word the
second job missed the target in every pair, which led to the admission window
of the specification. Changing the limit to 2,900 cycles on a scratch copy of
the testbench made every pair fail on its second job. In Verilator the test
passed in the run of ``.ci/run`` on 53d3d81 (``make test``).

``latency_wbp`` runs the same measurement under the write back-pressure that
the interface specification allows for the latency target (admission window).
AW and W are otherwise always ready, and every record write is held for 50
cycles in turn on its address, its first data beat or its last data beat. The
testbench counts at the port the cycles in which a record's address or data
waits, and fails unless the largest count is exactly 50. B responses come 1 to
400 cycles after the last W beat, in order (``+RESPONSE_DELAY`` sets another
bound). The test runs three phases after one bring-up:

#. the six pairs of ``latency_pair``;
#. 40 jobs from idle on rings 0 and 1 in turn, with reads of 400 cycles on ring
   1 and 100 on ring 0, admission opening once each ring holds a checked
   descriptor, so that a fast job follows a slow one back to back and the
   stream then settles at the rate of the match engine;
#. 64 jobs on the four rings with reads of 100 to 400 cycles, as in the
   throughput run.

Every job's latency is measured from the bus as in ``latency_pair``, and every
job must be at most 3,000 cycles. The k-th snapshot fetch and the k-th record
write of a ring must belong to its k-th job, every job must have exactly one
record, and the model checks each record.

=================================  ==========  =======================  ============================
Run, team simulator                Seed        Worst job                Result
=================================  ==========  =======================  ============================
Window 2,200, holds of 50 cycles   1 / 2 / 3   3,007 / 3,004 / 3,004    fail, pairs and stream
Window 2,200, holds of 0 cycles    1           2,954                    pass
Window 2,150 by register           1 / 2 / 3   2,954 / 2,954 / 2,955    pass
Window reset 2,100                 1           2,908                    pass
=================================  ==========  =======================  ============================

The figures are in cycles, from ``dv/run.sh latency_wbp large`` in the team
simulator from a random start state. With the holds the second job of a pair
misses the target by 2 to 4 cycles and the first fast job of the stream by up
to 7, in each case when its record is held on a data beat. A hold on the
address costs nothing at the port, because the address is presented long enough
before the data. The window bounds these jobs at 2,950 to 2,956 cycles without
holds, so the 50 cycles that the specification leaves for write back-pressure
are used up a few cycles early. The streams at the match engine's rate stay
below 2,800 cycles. At seed 1 the same run four-state from X also gave 3,007.
The scratch runs are not part of the suite. The window's reset value was then
lowered to 2,100 (large build), and the last row and the last row of the
``latency_pair`` table come from that RTL. With it the throughput run of the
large build gave 512.0001, 512.0000 and 512.0001 cycles per record at seeds 1
to 3, and ``throughput_st`` 512.5435, the same as with 2,200 (team simulator,
``SEED=n dv/run.sh throughput large``).

B responses later than about four record intervals (2,048 cycles) hold records
back. With ``+RESPONSE_DELAY=2000`` the worst job is unchanged (3,006 cycles),
with 3,000 it took 6,295 cycles and with 6,000 it took 18,356. No more than
four record writes were seen waiting for their B responses, over all rings
together.

MVDR weights tests
------------------

The tests of the MVDR weights live in ``dv/tb/hd_tb_tests_mvdr.svh`` and run on
both builds. A ring with WEIGHTS is modelled by its slot (512 bytes large, 256
small) and the slot base, which is CPL_BASE with the bits below the slot
taken as zero. Every weights ring of these tests is given a CPL_BASE 64 bytes
past a slot boundary, so the model also checks that the engine drops those
bits. Every record write to such a ring must be one burst of 11 beats, of
which the record takes the first 336 bytes (172 small) and the CRC covers
exactly those. Every record of a ring without WEIGHTS must have status bits
3:2 clear, in every test of the testbench.

The scoreboard checks each weights record in three steps:

#. Structure, from the specification alone: the header length (320 or 156),
   the weight status against the peak count (none without peaks, never 3),
   zero blocks for angles from the peak count on and for every angle when the
   status is not ok, zero bits above 7:0 in the exponent words, and zero
   weights from N on.
#. Bit for bit against the emulation: rank, peak count, peak indices,
   offsets and edge flags, the weight status and every word from byte 64 on.
   A record whose angles differ from the emulation's fails here, because the
   weights depend on them.
#. Against the float model, for a record with weight status ok: the relative
   error of each weight vector (the norm of the difference over the norm of
   the model's vector) and ``abs(w^H a - 1)`` with a taken from the stored
   codeword of the reported index. Every vector must have ``abs(w^H a - 1)``
   of at most 1%. The relative errors are counted, and only
   ``mvdr_accuracy`` judges them.

The expected records come from ``dv/tests/cases/hd_weights.py``, which runs
the emulation of ``dv/scripts/hd_fixed.py`` for the angles and the chain of
``dv/scripts/hd_mvdr.py`` (R_l, the QR array's MVDR pass and hd_mvdr) for the
weights, and adds the float model's weights of the same angles. For the
directed tests ``dv/tests/cases/generate.sh`` writes
``dv/tests/cases/weights_BUILD.txt``: every scene of the frame file at
load_frac 0, 0x148 and 0x1000, the same scenes at four further shapes (N = P -
2, P and P + 1 with Kb = P / 2, and the largest N with Kb = 2, where P is the
QR array's processor count, 8 large and 4 small), and the scenes of the rank
file (an all-zero block, a zero channel and two identical channels) at
load_frac 0 and 0x148. ``+WEIGHTS`` names another file. A job whose
expectation is missing from the file fails the test.

Each entry of the file is one weights job in whitespace-separated text:

.. code-block:: text

   weights SOURCE SCENE N KB S FB LOAD_FRAC STATUS RANK PEAK_COUNT
   INDEX OFFSET EDGE (four times, zero from the peak count on)
   Kmax x (Nmax + 1) words in hex, the record's bytes from 64 on
   float RE IM ... (PEAK_COUNT x N pairs, angle-major)

The file begins with ``wbuild BUILD Kmax Nmax``. SOURCE is ``frame``,
``rank`` or ``run`` (the scenes written at test time for the accuracy runs).

==================  ===============================================================================
Test                Stimulus and checks
==================  ===============================================================================
mvdr_format         Rings 1 and 2 with WEIGHTS (ring 2 of four slots, so its records wrap) beside
                    rings 0 and 3 without. Every frame scene on each ring, ring 2 cycling
                    load_frac through 0, 0x148 and 0x1000. RING_CTRL must read WEIGHTS and
                    ENABLE after the one write that sets both on a disabled, idle ring
mvdr_shapes         Frame scenes 0 and 1 at each of the four further shapes on a weights ring,
                    between jobs of the target size: N below P (one sweep), N at P, N one above
                    P (one recirculated row) and Kb = 2 at the largest N
mvdr_poison         On one weights ring, between good jobs that each carry other weights: a job
                    poisoned at admission (Kb above N, 0x31), one at the snapshot check (CRC,
                    0x21), one in its match pass (double flip in a word of bank 1, 0x42) and an
                    all-zero block with no peaks (status none). Bank 1 must then be INVALID with
                    ECC_UNCORR at 1, and its reload must complete, after which a job on bank 1
                    gets its weights
mvdr_ecc            A single flip in the first word of the strongest peak's codeword is corrected
                    twice (the match pass and the fetch, ECC_CORR 2) and the weights are
                    unchanged. A flip in a codeword two steps from every peak is corrected
                    once. A double flip made in the cycle after the match pass has read the
                    peak's word (seen at the bank RAM's port) is found by the fetch: record
                    0x42 with no angles and no weights, ECC_UNCORR 1, ECC_LAST on that word,
                    bank 0 INVALID. The reload of bank 0 must complete, and a self-test with
                    WEIGHTS on it must pass, followed by a weights job
mvdr_singular       The rank scenes at load_frac 0 and 0x148: the all-zero block has no peaks
                    (none), a zero channel and two identical channels are singular without
                    loading and the zero channel is ok with it. Control outputs and W data
                    must stay known. A reload of the bank must then complete
mvdr_weights_reg    Reset values and fields of ST_MVDR and RING_CTRL.WEIGHTS. WEIGHTS set on an
                    enabled ring with jobs in flight, and in the write that clears ENABLE, is
                    refused whole (pslverr, PROG_ERROR[1], programming error source) and the
                    records keep the 64-byte slot. WEIGHTS written in the first cycle after a
                    read that shows the ring disabled but not idle is refused. Once idle, the
                    write is taken and later records are long, a write that clears WEIGHTS on
                    the live ring is refused, and one write that sets ENABLE and clears WEIGHTS
                    on the idle ring is taken. ST_MVDR is refused while a self-test is pending
                    (PROG_ERROR[5]) and taken after CANCEL
mvdr_slverr         Long record writes answered twice with SLVERR and once with DECERR are each
                    written again whole, CPL_PROD passes every record and the ring keeps running
mvdr_safe           The W channel is held after five beats of a long record and the safe state is
                    entered (a refused write at class 2). The burst must complete with all 11
                    beats and no address may rise. A job placed in the safe state must not be
                    fetched. The engine reset and the recovery scan over the long slots then
                    bring every record, a rewritten one equal to the first
mvdr_reset          The engine reset, then rst_ni, at three points of a weights job on ring 0
                    with another on ring 1: 200 cycles after the match pass reads the peak's
                    word (the MVDR pass runs beside the match pass), in the cycle of the fetch's
                    read of that word, and three cycles after the AW of its record. After each,
                    the recovery scan and exactly one record per job, a rewrite equal to the
                    first
mvdr_selftest       A self-test on frame scene 0 with ST_MVDR.WEIGHTS and load_frac 0x148 while a
                    weights ring runs. The expected signature carries the emulation's plain
                    signature on over the weight words of the reported angles. It must pass, a
                    mismatch must follow when the lowest bit of weight 0 of angle 0 is flipped
                    in the expectation, and without WEIGHTS the plain signature must pass
mvdr_accuracy       Generated scenes (200 in ``make test``, ``JOBS``) on four weights rings,
                    load_frac drawn per scene log-uniform over 1 to 4,096. At least 99% of the
                    weight vectors within 1% of the float model, every vector within 1% of
                    ``w^H a = 1``
mvdr_accuracy0      The same scenes at load_frac 0. The figures are printed and not judged
mvdr_throughput     Four weights rings, frame scenes at load_frac 0x148, AW and W ready in 60% of
                    the cycles, 2,000 jobs in ``make test``. At most 1,536 cycles per record (768 small)
                    by the fit of the throughput run, and a latency of at most 5,000 cycles (large)
mvdr_mixed          Ring 0 with WEIGHTS and rings 1 to 3 without, admitted in turn (1:3), 800
                    jobs in ``make test``. Every DoA record within 3,000 cycles (large). The rate
                    and the weights latency are printed
==================  ===============================================================================

``mvdr_accuracy`` and ``mvdr_accuracy0`` take their scenes from the scene
generator at test time, as ``accuracy`` does, and their expected records from
``dv/tests/cases/hd_weights.py --source run --draw SEED``, which takes about
a second a scene, so ``make test`` runs them at 200 scenes. The 2,000-scene
figures of the weights come from the emulation's error budget (numeric
precision section of the microarchitecture). ``mvdr_ecc`` and
``mvdr_selftest`` take the plain signature of frame scene 0 from the
emulation (``+ST_SIG``), as ``selftest`` does. The four measurement tests run
without coverage, as the other measurement tests do.

On the integrated RTL (Verilator, seed 1, before the CI run that the README
names), ``mvdr_format``, ``mvdr_shapes``, ``mvdr_poison``, ``mvdr_ecc``,
``mvdr_singular``, ``mvdr_slverr``, ``mvdr_safe``, ``mvdr_reset`` and
``mvdr_selftest`` passed in both builds. ``mvdr_weights_reg`` failed in both
builds because it disabled its ring before every submitted job was admitted,
and the specification stops admission when ENABLE clears. The test now waits
for the admissions first. In the run of ``.ci/run`` on 861af25 every one of
the 14 tests passed in both builds, with the figures that the README gives.

Results
-------

=======================================  ==============  ==============  ========
Figure                                   Small           Large           Target
=======================================  ==============  ==============  ========
Cycles per record, Verilator             256.0001        512.0000        256, 512
Worst latency, last snapshot beat to     1,570           2,663           3,000
record write (cycles), Verilator
Qualifying scenes with the model's       1,024 of 1,025  698 of 698      99%
indices                                  (99.9%)         (100%)
Matched offsets within 0.05 grid step    3,074 of 3,074  2,792 of 2,792  all
=======================================  ==============  ==============  ========

The figures are from seed 1 with 2,000 jobs or scenes, in Verilator, in the
run of ``.ci/run`` on a2410bc, whose RTL is that of 53d3d81 (``make test``,
tests ``throughput`` and ``accuracy``). The latency target applies to the
large build only.

The rate is the slope of a least-squares fit of record completion times
against record number, over every record after the first four. The random
write back-pressure moves a single record time by up to a few tens of cycles,
which would move a rate taken from the first and last records alone by up to
0.06 cycles. The fit resolves the rate to about 0.001 cycles per record, so a
rate above the target plus 0.001 (two cycles over 2,000 jobs) fails.

Team simulator
--------------

Two targets run every top-level test of ``dv/tests.txt`` in the team
simulator at seed 1, outside CI. ``make test-x`` starts the whole testbench
and design four-state from X, so an unknown value that reaches a control
output, an accepted AXI or APB beat or a record fails the test.
``make test-random-start`` starts the design in two states from a random
state, which runs the testbench and the design's assertions under a second
scheduler but shows no unknown value inside the design. Each test is a make
job of its own (``make -j2 test-x`` runs two at a time), and both targets
close with the report of ``dv/regress.sh``. A test listed as failing in the
known issues is reported as such and does not fail the target, and any other
failure does. ``JOBS`` on the command line sets the job count of the
measurement tests. Note that ``throughput_st`` fails with fewer than about
1,760 jobs in the small build and 880 in the large build, because its run
must outlast the self-test interval of 450,000 cycles.

``make -j2 test-x`` and then ``make -j2 test-random-start`` were run on both
builds on the release RTL (781b6f6), with each simulation on one thread and
the default 2,000 jobs in the measurement tests. All 131 top-level tests
passed in both runs, 65 of the small build and 66 of the large build, so every
test that the tables above mark "S pass   " has since passed from X. No
unknown value reached a control output, an accepted beat or a completed read,
Test               Small          Large
=================  =============  =============
``throughput``     62 s           144 s
``throughput_st``  99 s           272 s
``accuracy``       69 s           217 s
=================  =============  =============

``make test-random-start`` last ran on the RTL with the 27-bit QR word,
before the other fixes of this version, and every top-level test of both
builds passed but ``meet_ringsize``, which was fixed after that run. Neither
target was run on the RTL of 53d3d81 or later.
=======
and the simulator reported no failed assertion. The two runs gave the same
figures. The rates were 256.0000 and 512.0001 cycles per record, with a worst
latency of 1,573 and 2,639 cycles, and 256.0818 and 512.5435 with the
self-test running. Peak indices matched in 1,024 of 1,025 qualifying scenes in
the small build and 698 of 698 in the large build, and every matched offset
was within 0.05 step. The runs took 17 and 16 minutes with two tests at a time
on a shared machine with a load of 5 to 27. The measurement tests took the
following times, scene generation included.

=================  ===========  ===========  ============  ============
Test               Small, X     Large, X     Small, rand.  Large, rand.
=================  ===========  ===========  ============  ============
``throughput``     23 s         66 s         37 s          117 s
``throughput_st``  25 s         83 s         53 s          131 s
``accuracy``       30 s         73 s         42 s          146 s
=================  ===========  ===========  ============  ============

An assertion whose consequent reads state that the engine reset clears
carries ``!clear_i`` in its antecedent. ``disable iff`` reads the current
value of the clear, which has already fallen at the edge where the clear
acts, so an attempt that starts on that edge is not disabled and fails one or
two cycles later. Verilator evaluates the condition at the clock edge and
does not show this.

Gate-level test
---------------

``make gate`` runs the gate-level tests on the synthesized netlist of the
small build (top ``hd_doa_small`` in ``build/syn/hd_doa_small``), and
synthesizes the small build first when the netlist is missing or older than
the RTL. The gate-level tests are ``frame``, ``smoke``, ``reset``, ``e2e``,
``alive``, ``safe`` and every ``ctrl_*`` test of ``dv/tests.txt``, each a
make job of its own with the report of ``dv/regress.sh`` at the end, and
``GATE_TESTS`` on the command line names others. The
simulator runs the netlist in four states from X, with the cell models of the
PDK and their timing paths and checks off. The testbench is the top-level one
with ``HD_NETLIST`` defined (file list ``dv/gate/hd_gate.f``). In that mode it
instantiates ``hd_doa_small`` and takes the outputs of the netlist 1 ns after
each clock edge, because the flops of the cell models change in the same
step as the edge. The memory macros have no usable simulation model, so
``dv/gate`` holds behavioral models of the four that the netlist uses
(``fakeram7_128x64``, ``fakeram_256x128``, ``fakeram7_256x32`` and
``fakeregfile_128x64``). They are stricter than the RTL memory model, as
Memory macros (Differences from the behavioral model) describes.

Every test, in the RTL and on the netlist, checks the control outputs after
each reset. From the first clock edge after ``rst_ni`` is released, the test
fails when any of the following is X or Z:

======================  ==================================================
Interface               Outputs
======================  ==================================================
APB                     ``pready``, ``pslverr``
AXI                     ``arvalid``, ``rready``, ``awvalid``, ``wvalid``,
                        ``wlast``, ``bready``
Safety and interrupts   ``fault_pair_o``, ``irq_done_o``, ``irq_error_o``
Own alive counter       ``own_alive_count_o``, ``own_alive_strobe_o``
======================  ==================================================

While ``rst_ni`` is asserted, ``pready``, ``arvalid``, ``awvalid`` and
``wvalid`` must be 0. The testbench prints the number of reset ends it
checked, and a test in which no reset ended under the check fails. With the
netlist's ``rst_ni`` held at X through the first reset, the check failed at
the first edge after the release, as it must.

The payload of every accepted beat must be known as well. A test fails on an
unknown field of an AR or AW request, on an unknown data, strobe or last bit
of a W beat, and on unknown ``prdata`` when an APB read completes. Each of
these three checks failed ``frame`` when one bit of the signal was forced to X
after reset.

The netlist mode leaves out what needs the design's hierarchy:

* the design's own assertions, which synthesis removes,
* the checkers of the formal properties, which are bound into hd_cond, hd_cb,
  hd_e2e and hd_jobs,
* the codebook backdoor (``flip_bit`` and ``peek``), so ``reload``,
  ``selftest`` and ``corner`` fail in this mode.

The netlist of commit 781b6f6 (469,796 cells, 85,497 registers), synthesized
for the small build's layout by the same target that ``make gate`` calls,
passed every gate-level test at seed 1 (``make -j2 gate``). The 17 tests took
12 minutes, two at a time, on a shared machine with a load of 5 to 28.

=========================  ===================================  ==========
Test                       Result                               Run time
=========================  ===================================  ==========
``frame``                  Pass, 16 records, 1 reset end        37 s
``smoke``                  Pass, 1 record, 2 reset ends         18 s
``reset``                  Pass, 61 records, 6 reset ends       82 s
``e2e``                    Pass, 73 records, 1 reset end        124 s
``alive``                  Pass, 9 records, 1 reset end         32 s
``safe``                   Pass, 16 records, 2 reset ends       192 s
``ctrl_regs``              Pass, 1 reset end                    3 s
``ctrl_safety``            Pass, 5 records, 1 reset end         4 s
``ctrl_alive``             Pass, 1 reset end                    4 s
``ctrl_timer``             Pass, 1 reset end                    4 s
``ctrl_rings``             Pass, 18 records, 1 reset end        67 s
``ctrl_retry``             Pass, 28 records, 2 reset ends       219 s
``ctrl_credit``            Pass, 26 records, 1 reset end        161 s
``ctrl_engreset``          Pass, 10 records, 1 reset end        151 s
``ctrl_watchdog``          Pass, 2 records, 2 reset ends        230 s
``ctrl_watchdog_write``    Pass, 2 records, 1 reset end         57 s
``ctrl_st_admit``          Pass, 9 records, 1 reset end         57 s
=========================  ===================================  ==========

The records column counts the records checked by the reference model, and
the reset ends are those checked for unknown control outputs. The other
top-level tests were not run on the netlist, and ``make gate`` was not run
on the RTL of 53d3d81 or later. ``reload``, ``selftest`` and
``corner`` need the codebook backdoor, and the large build's netlist is not
simulated.

Coverage
--------

The line and branch figures of both builds are in the README's results,
from ``make coverage``. They count the top-level tests of ``dv/tests.txt``
at seed 1 without the measurement tests, and leave out the unit tests.


Cover points
------------

The cover points are cover properties in ``dv/tb/hd_tb_cover.sv``, which the
testbench instantiates beside the design. They sample the ports, the APB and
AXI transfers and every record at its first acceptance by the reference
model. A run with ``COVERAGE=1`` counts each under its label, and every one
must be hit by a test of ``dv/tests.txt``.

A reset is placed in the phase that the bus and the host show in its cycle.
An AW or W transfer waiting, a W burst open or a B response due makes it
"writing records". Otherwise an AR waiting or a read burst open makes it
"fetching". Otherwise a published job without its record, on an enabled ring
with CTRL.ENABLE set, makes it "computing", and with no such job the block is
"idle". A bank is taken as INVALID after CB_CMD START, LOADING when the
codebook stream's AR is accepted or BANK_STATUS reads 1, and VALID or INVALID
as BANK_STATUS reads after the load.

The last column names the tests that hit each point in a coverage run of the
small build at seed 1 on an earlier RTL (every test of ``dv/tests.txt``
except ``throughput`` and ``accuracy``).

===========================  ==========================================================  ==========================
Label                        Event                                                       Tests
===========================  ==========================================================  ==========================
``cp_counter_wrap``          Good record of a job whose descriptor counter wrapped past  frame, skip, e2e and most
                             0 (descriptor counters start at FFFC + r)                   others
``cp_low_rank``              Good record with the low-rank flag                          rank, frame and most
                                                                                         others
``cp_plateau``               Good record with a peak off the edge at offset +0.5, which  fullscale, limits
                             only a plateau of even width gives
``cp_edge_peak``             Good record with an edge flag                               limits
``cp_kb_above_n``            Record with code 0x31                                       limits, classes
``cp_fault_11``              Record with code 0x11                                       e2e, skip, classes
``cp_fault_12``              Record with code 0x12                                       e2e
``cp_fault_13``              Record with code 0x13                                       e2e
``cp_fault_14``              Record with code 0x14                                       e2e
``cp_fault_15``              Record with code 0x15                                       skip, slverr
``cp_fault_21``              Record with code 0x21                                       e2e, skip
``cp_fault_22``              Record with code 0x22                                       e2e, skip
``cp_fault_23``              Record with code 0x23                                       e2e
``cp_fault_24``              Record with code 0x24                                       e2e
``cp_fault_25``              Record with code 0x25                                       slverr, classes
``cp_fault_31``              Record with code 0x31                                       limits, classes
``cp_fault_32``              Record with code 0x32                                       limits
``cp_fault_33``              Record with code 0x33                                       limits
``cp_fault_34``              Record with code 0x34                                       limits
``cp_fault_35``              Record with code 0x35                                       limits
``cp_fault_36``              Record with code 0x36                                       limits
``cp_fault_41``              Record with code 0x41                                       limits, e2e, bank
``cp_fault_42``              Record with code 0x42                                       reload
``cp_fault_51``              Record with code 0x51                                       alive
``cp_ring_priority``         Record of a ring while an enabled ring of lower priority    admission
                             waits with a job published earlier
``cp_ring_round_robin``      Record of a ring right after one of another ring of equal   admission, frame and most
                             priority that still has jobs waiting                        others
``cp_bank_invalid_loading``  INVALID to LOADING                                          smoke and every test
``cp_bank_loading_valid``    LOADING to VALID                                            smoke and every test
``cp_bank_loading_invalid``  LOADING to INVALID                                          e2e, bank
``cp_bank_valid_invalid``    VALID to INVALID                                            e2e, bank, progerr
``cp_rst_idle``              rst_ni with the block idle                                  reset, smoke, safe
``cp_rst_fetching``          rst_ni while fetching                                       reset
``cp_rst_computing``         rst_ni while computing                                      reset
``cp_rst_writing``           rst_ni while writing records                                reset
``cp_eng_rst_idle``          Engine reset with the block idle                            reset, alive, progerr
``cp_eng_rst_fetching``      Engine reset while fetching                                 reset, classes
``cp_eng_rst_computing``     Engine reset while computing                                reset, classes, safe,
                                                                                         progerr
``cp_eng_rst_writing``       Engine reset while writing records                          reset
``cp_selftest_pass``         ST_PASS read as nonzero                                     selftest
``cp_selftest_mismatch``     ST_MISMATCH read as nonzero, or FAULT_STATUS with source    selftest
                             18
``cp_selftest_skip``         ST_SKIP read as nonzero, or FAULT_STATUS with source 19     selftest
===========================  ==========================================================  ==========================

``cp_fault_42`` needs an uncorrectable codebook word, which ``reload`` makes,
and the three self-test points need ``selftest``. Both tests joined
``dv/tests.txt`` after the coverage run that filled the last column, so their
rows name them from the tests' own checks. The coverage step of the run of
``.ci/run`` on 53d3d81 hit all 41 points in both builds.

Known failures
--------------

No test of ``dv/tests.txt`` failed in the run of ``.ci/run`` on 53d3d81, and
the accuracy run meets both its targets on both builds (see Results). A test
that fails stays in the suite and is listed in Known issues.
