Known issues
============

This is the one list of failing tests, missed targets, features not built
yet and weaknesses found by reasoning or by a probe. A test named in the
first column of the first table still runs in ``make test`` and is reported,
but does not fail the run.

Failing tests
-------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Test
     - Reason
   * - ``accuracy-small``
     - Misses the accuracy target (below). The test stays in and fails.
   * - ``accuracy-large``
     - Misses the accuracy target (below). The test stays in and fails.

Missed targets
--------------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Target
     - Best figure and reason
   * - Accuracy, offsets within 0.05 grid step
     - 3,069 of 3,070 matched peaks in the small build and 2,789 of 2,791 in
       the large build at seed 1 (``make test``, tests ``accuracy-small`` and
       ``accuracy-large``), and 3,097 of 3,100 and 2,728 of 2,729 at seed 2
       (``make -k accuracy SEED=2``). The peak-index target is met in all four
       runs. The widening of the basis and QR words to 24 bits was the attempt
       made for this target, and it took the offset misses from about 200 per
       run to one to three. The emulation of ``dv/scripts/hd_fixed.py``
       reproduces each remaining miss, and every one is an interpolated
       offset past 0.05 step at a matching peak index (class (d) of the
       numeric precision section of the microarchitecture). No second attempt
       was made in this release.
   * - Layout sign-off (``make pnr``), small build
     - The small build whole has no layout sign-off. Its second layout
       failed detailed routing with 134 M4 violations, three of them shorts,
       at the pin edge of one ``fakeregfile_128x64`` score RAM of hd_peak,
       where the router dropped vias from the M5 track that crosses the
       pins onto the macro's supply pins. Extraction stopped there, so that
       layout has no timing figure and no equivalence proof. The best figure
       is the first layout, from the RTL before ``hd_add_split``: every net
       routed, no DRC violation, setup slack +313 ps (WC) and +1,144 ps (BC),
       hold slack +52 ps and +23 ps, with an equivalence proof that gave no
       verdict within its hour. After these two attempts the miss is listed
       here. A wider macro halo than the 2 um of the layout settings, or a
       fixed placement of the score RAMs, is the likely cure, and the
       equivalence proof of the whole small build needs more than an hour.
       Every unit of the large build passes (``syn/README.rst``).

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Where
     - Weakness
   * - Team simulator
     - ``make test-4state`` starts the design in two states from a random
       state, so an unknown value inside the design does not show there. The
       top-level tests starting from X are run by hand only, and so are the
       unit testbenches in the team simulator. The last such run covered every
       top-level test of both builds before the ``ctrl_*``, ``format`` and ``corner``
       tests were added, and no unknown value reached a control output or an
       accepted AXI or APB beat. The unit testbenches of hd_cond, hd_cov,
       hd_cb, hd_qr, hd_match, hd_axi, hd_jobs, hd_e2e and hd_safety were run
       from X by hand as well.
   * - Gate-level test
     - ``make gate`` runs one test (``frame``) on the small build's netlist.
       It leaves out the design's assertions, the formal checkers bound into
       the units and the codebook backdoor, so ``reload`` and ``selftest``
       cannot run on the netlist. The large build's netlist is not simulated.
       ``smoke``, ``reset``, ``e2e``, ``alive`` and ``safe`` were also run on
       the small build's netlist by hand, and passed.
   * - Planted faults
     - Rows M22 and M39 are waived with their reasons in
       ``dv/mutants/waived.tsv``, the most the table allows. Both are
       equivalent at the ports of hd_qr in two-state simulation, and eqy
       proves all of M39's processor but the mutated register, because the
       masking runs through the CORDIC pipeline and the stored row. In four
       states the phantom element of M39 would carry unknown data. The
       equivalence proof of M07 in the large build did not finish within an
       hour and only the small-build proof runs in CI.
   * - Formal proofs
     - The CRC lemma of hd_e2e is proved for one object on one stream to a
       depth of 10 cycles, and the verdict proof (depth 12) assumes it for
       interleaved streams. The CRC cell is proved for 4 to 16 bytes only,
       which covers the small build. The hd_jobs order proofs are bounded:
       two wraps of one ring of two entries at a time (30 cycles), and all
       four rings for 20 cycles. An unbounded proof did not converge.
   * - Timing
     - Synthesis figures are estimates before layout. With 150 ps held back
       for wires, the whole builds meet 450 MHz by 31 ps (small) and 3 ps
       (large), hd_qr alone by 5 ps and hd_cov by 2 ps (``make synth``,
       ``make synth-unit``). Synthesis trades spare time for area, so these
       say that the clock is met and little about margin, and its estimate
       moves by tens of picoseconds with changes elsewhere in the design.
       The adders on the latest paths (micro-rotations, the complex sums,
       lane tree and accumulators of hd_match) are built from a split adder
       cell because a plain sum of that width became one ripple chain.
   * - hd_e2e verdict
     - The verdict comes 7 cycles after an object's last beat, against 5 in the
       planned cycle budget, because it waits for the object's landing
       words.
       The large-build latency still meets its target.
   * - hd_cond slot hold
     - hd_cond keeps its staging slot until its last second-pass read, about
       360 cycles per job in the large build against 64 to 128 in the budget.
       Both throughput targets are met with two slots.
   * - AXI stray beats
     - An R beat with a wrong RLAST on an outstanding burst is reported as
       stray but still delivered to its object, which then fails its checks.
       A stray B response on a ring whose oldest write has already completed
       its last W beat cannot be told from the real response and is taken as
       it. If the real response then fails, that record is missing from its
       slot, and the host's scan finds it, because the slot fails its CRC or
       counter check. Stray beats are also reported during an engine-reset
       drain and in the safe state.
   * - Throughput margin
     - The match engine is busy every cycle at the target sizes, so both
       builds run exactly at their targets with no margin: 256.000 (small)
       and 512.000 (large) cycles per record at seeds 1 to 3 (``make test``,
       test ``throughput``, and ``make throughput SEED=2`` and ``SEED=3``). Any stall
       of the match engine shows directly in the rate.
   * - Random test
     - ``random`` accepts either outcome where a counter fault hides behind
       another fault of the same object, and where the resync source meets
       a skip count already at its limit. It injects no ECC bit flips, runs
       no self-test and never lets record-write retries run out, and it
       checks angles only of jobs whose scene has a model expectation.
   * - Bus watchdog
     - The AXI manager is watched as one stage, so a read or write that the
       interconnect never answers trips the watchdog only once every other
       AXI handshake has stopped for WATCHDOG + 1 cycles. While other streams
       keep moving, the hung transaction shows only as a job that never
       finishes. An engine reset drains outstanding transactions and so
       cannot end while one hangs, and only ``rst_ni`` recovers from it.
   * - Records after a ring stops
     - A record that had passed assembly when its ring's write retries ran
       out is still written after STOPPED is set. It is the record that the
       host's recovery scan writes again, bit for bit, so nothing is lost or
       duplicated, but the slot is written once more than the specification's
       description of a stopped ring suggests.
   * - Outcomes not specified
     - The interface specification gives no outcome for these meetings:
       re-enabling a stopped ring without the recovery writes (the completion
       window can then hold the records of every ring), a RING_SIZE write
       while descriptors are prefetched (they are kept under the old size
       until a DESC_CONS write), a write of calibration, RANK_FRAC,
       RANK_FLOOR, POISON_RINGS or CPL_HOST_CONS in the cycle of an
       admission, a PRIORITY change during arbitration, RETRY, SKIP_LIMIT or
       WATCHDOG lowered below a running count, and RING_SIZE,
       REC_COUNTER and self-test setup writes during an engine-reset drain.
       A write to an undefined calibration address of a set in use raises a
       programming error as well as the bus error that the specification
       names. Tests do not check these cases.
