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

A scene counts for accuracy when every reported model peak stands at least
0.5 dB above the threshold, the best unreported local maximum lies at least
0.5 dB below the last reported peak (and below the threshold when fewer than
K peaks are reported), and no r_kk lies within 25% of RANK_FLOOR. Over such
scenes the set of peak indices must equal the model's in at least 99% of the
scenes, and every matched offset must lie within 0.05 grid step (1,638 units
of 2^-15). Ranks are compared where no r_kk lies within 25% of either rank
limit. The block exponent is compared in every scene.

Tests
-----

==========  ====================================================================  ====================================  ============
Test        Checks                                                                Covers                                Status
==========  ====================================================================  ====================================  ============
smoke       Reset value of every register, PSLVERR for undefined addresses,       Registers, APB4                       see below
            read-only writes and each refused write, masked address bits, a
            second codebook START while busy, one job end to end
frame       Jobs on all four rings with AW and W back-pressure, every record      Use case 1                            see below
            against the model, IDLE and no fault at the end
e2e         Corrupted CRC, replayed, reordered, wrong data ID and wrong length    Use case 2                            see below
            descriptor, snapshot block and codebook load, fault code and no
            angles, other rings continue, fault pair within 32 cycles
limits      Every descriptor limit at and one above its value, alignment,         DR2, Kb above N                       see below
            invalid bank, configuration reject source
skip        Gap window 1 with a descriptor SLVERR, a snapshot CRC fault, a job    DR3, counter wrap in the window       see below
            poisoned while the ring's previous snapshot is in flight, and
            snapshot counters 12, 11, 13, 14
slverr      SLVERR mid-snapshot, a record write retried once, retries run out     Use case 5                            see below
            (ring stops, writes nothing more) and host recovery
reset       rst_ni and engine reset with a W burst open and reads outstanding,    DR4, DR5, use case 5                  see below
            an APB access right after each, recovery with every record once,
            and SLVERR on record k, OKAY on k + 1, rst_ni, recovery
rank        All-zero block, one zero channel, two identical channels: rank,       DR6                                   see below
            low-rank flag, no peaks at rank 0
alive       Every source: window maximum passes, one past it fails, stall,        Use case 3                            see below
            jump, early, silent expiry, reaction classes 0 to 2, own counter
            in the safe state, a poisoned burst and recovery without resync
safe        Safe state from a class-2 source: no AXI request and no record,       Safety                                see below
            left by engine reset and by rst_ni
admission   A ring whose host stops consuming does not block the others,          Admission                             see below
            highest priority first, round-robin among equals
fullscale   Samples of -32768 with L x S = 256, a plateau across the codebook     DR12, DR8                             see below
throughput  Cycles per record in steady state and worst latency, at read          Throughput and latency targets, DR9   see below
            latency 100 to 400 with write back-pressure (``JOBS``)
accuracy    Peak indices and offsets over random scenes (``JOBS``, 2,000 by       Accuracy target                       see below
            hand)
==========  ====================================================================  ====================================  ============
