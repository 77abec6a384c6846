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
of the measurement tests, and ``PLUSARGS`` passes further plusargs. Verilator
runs with ``--assert``, ``--x-assign unique``, ``--x-initial unique`` and
``+verilator+rand+reset+2``. Another simulator is called through the variable
``SIM_CMD_<name>`` with the file list, the seed and the plusargs. The list of
tests and builds is ``dv/tests.txt``.

Every test has a cycle watchdog (``+TIMEOUT``), and every APB access fails the
test when ``pready`` does not come within 20,000 cycles. A test passes only
when it prints ``TEST PASSED`` and no check has failed.

Models
------

The memory model returns each read burst after a latency drawn uniformly from
100 to 400 cycles. It returns bursts of one ID in order and interleaves beats
of different IDs at random. AR, AW and W ready and the B delay are random. It
checks every burst for INCR type, full width, at most 16 beats, no 4 KB
crossing, zero attributes and full strobes, and counts the reads in flight.
A test can answer a chosen read beat or record write with SLVERR, inject stray
R and B beats, and mark the beat that carries a corruption. ``rst_ni`` drops
every open transaction of the model.

The safety manager flags a fault pair code other than 2'b01 and 2'b10 and any
unknown value on an output. After each injected corruption it measures the
cycles from the marked beat (the header beat for ID, length and counter
faults, the last beat for a CRC fault, the error beat for SLVERR) to the fault
pair leaving idle, and fails above 32.

The host recovers a ring after a reset by scanning its completion ring
forward from its own consumer index and expected record counter. It stops at
the first slot whose CRC, counter, data ID or ring index is wrong, then writes
DESC_CONS, REC_COUNTER and CPL_HOST_CONS, resyncs both streams of the ring and
enables it again. A rewritten record must equal the one already accepted.

Accuracy rule
-------------

A scene counts for accuracy when the model's result is well conditioned:

* every reported model peak stands at least 0.5 dB above the threshold,
* the best unreported local maximum lies at least 0.5 dB below the last
  reported peak, and below the threshold when fewer than K peaks are reported,
* no r_kk lies within 25% of RANK_FLOOR,
* the peak indices do not change when the columns with r_kk below eight times
  RANK_FLOOR are dropped, because such columns are mostly rounding noise in a
  20-bit QR,
* no single-point peak has an interpolated offset above 0.375 grid step,
  because the neighbouring codeword then scores almost the same.

About 13% of random scenes qualify. Over these scenes the set of peak indices
must equal the model's in at least 99% of the scenes, and every matched offset
must lie within 0.05 grid step (1,638 units of 2^-15). Ranks are compared where
no r_kk lies within 25% of either rank limit. The block exponent is compared in
every scene. The throughput run prints the same figures but leaves the verdict
to the accuracy run.

Tests
-----

The status columns give the result at seed 1 in Verilator (V) and in the team
simulator run by hand (S), on the RTL of the current landing.

==========  ==================================================================  ======================  ============  ============
Test        Checks                                                              Covers                  Small         Large
==========  ==================================================================  ======================  ============  ============
smoke       Reset value of every register, PSLVERR for undefined addresses,     Registers, APB4         V pass,       V pass,
            read-only writes and each refused write, masked address bits, a                             S pass        S pass
            second codebook START while busy, one job end to end
frame       Jobs on all four rings with AW and W back-pressure, every record    Use case 1              V pass,       V pass,
            against the model, IDLE and no fault at the end                                             S pass        S pass
e2e         Corrupted CRC, replayed, reordered, wrong data ID and wrong length  Use case 2, DR4         V fail (1),   V fail (1),
            descriptor, snapshot block and codebook load, stray R and B                                 S fail (1)    S fail (1)
            beats: fault code and no angles, other rings continue, fault pair
            within 32 cycles
limits      Every descriptor limit at and one above its value, alignment,       DR2, Kb above N         V pass,       V pass,
            invalid bank, configuration reject source                                                   S pass        S pass
skip        Gap window 1 with a descriptor SLVERR, a snapshot CRC fault, a job  DR3, counter wrap       V pass,       V pass,
            poisoned while the ring's previous snapshot is in flight, and                               S pass        S pass
            snapshot counters 12, 11, 13, 14
slverr      SLVERR mid-snapshot, DECERR on a descriptor, a record write         Use case 5              V pass,       V pass,
            retried once, retries run out (ring stops, writes nothing more),                            S pass        S pass
            host recovery
reset       rst_ni and engine reset with a W burst open and reads               DR4, DR5, use case 5    V pass,       V pass,
            outstanding, an APB access right after each, recovery with every                            S fail (2)    S fail (2)
            record once, then SLVERR on record k, OKAY on k + 1, rst_ni,
            recovery
rank        All-zero block, one zero channel, two identical channels: rank,     DR6                     V pass,       V pass,
            low-rank flag, no peaks at rank 0                                                           S pass        S pass
alive       Every source: window maximum passes, one past it fails, stall,      Use case 3              V pass,       V pass,
            jump, early, silent expiry, reaction classes 0 to 2, own counter                            S pass        S pass
            in the safe state, a poisoned burst and recovery without resync
safe        Safe state from a class-3 source: no AXI request and no record,     Safety                  V pass,       V pass,
            kept after the status is cleared, left by engine reset and by                               S pass        S fail (2)
            rst_ni
admission   A ring whose host stops consuming does not block the others,        Admission               V pass,       V pass,
            highest priority first, round-robin among equals                                            S pass        S pass
fullscale   Samples of -32768 with L x S = 256, a plateau across the codebook   DR12, DR8               V pass,       V pass,
                                                                                                        S pass        S pass
throughput  Cycles per record in steady state and worst latency, at read        Throughput, latency,    V pass        V fail (4),
            latency 100 to 400 with write back-pressure (``JOBS``)              DR9                                   S pass
accuracy    Peak indices and offsets over random scenes (``JOBS``, 2,000 by     Accuracy                V fail (3)    V fail (3)
            hand)
==========  ==================================================================  ======================  ============  ============

Results
-------

=======================================  ==============  ==============  ========
Figure                                   Small           Large           Target
=======================================  ==============  ==============  ========
Cycles per record (throughput run)       256.00 (2,000)  512.01 (200)    256, 512
Worst latency, last snapshot beat to     1,306           2,598           3,000
record write (cycles)
Clear scenes with the model's indices    257 of 266      11 of 12        99%
Offsets within 0.05 grid step            734 of 779      44 of 44        all
=======================================  ==============  ==============  ========

The figures are from Verilator at seed 1. The job counts are in parentheses,
and the large accuracy figures come from 400 scenes.

Known failures
--------------

1. A job naming a bank whose reload has just failed (BANK_STATUS reads
   INVALID) runs and gets fault 0x00 instead of 0x41. A bank that was never
   loaded is rejected correctly.
2. The team simulator reports the RTL's own handshake-stability assertions
   (``a_job_stable``, ``a_row_stable``, ``a_qh_stable``, ``a_result_stable``
   and ``a_out_stable`` in the FIFOs) failing at the engine clear, when valid
   drops without ready. Verilator does not report them. Every check of the
   testbench passes in both.
3. In 2,000 random scenes of the small build, 9 of 266 clear scenes differ
   from the model, all but one by a single codeword, and 45 of 779 offsets
   differ from the model's by more than 0.05 grid step. In 400 scenes of the
   large build, 1 of 12 clear scenes differs.
4. The large build's throughput run measures 512.01 cycles per record over
   195 records in Verilator (512.0 in the team simulator), against 512.
