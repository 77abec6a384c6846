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
   * - ``meet_ringsize-small``
     - A descriptor read that a DESC_CONS write drops while it is still
       outstanding goes through the stream checks when it lands and sets the
       reference after a RESYNC, so the read of the same slot that follows
       fails its counter check (code 0x12), where the specification discards
       the dropped read. A likely fix is to land a dropped read without its
       stream check, or to refuse DESC_CONS while a descriptor read of the
       ring is outstanding.
   * - ``meet_ringsize-large``
     - As ``meet_ringsize-small``.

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
     - The small build whole has no layout sign-off. Its third layout, from
       ad62098 with the score RAMs' pin edges aligned to the M5 tracks and
       the rows in front of them cut, routed every net with no DRC violation,
       with setup slack +287 ps (WC) and +1,089 ps (BC) and hold slack +50 ps
       and +19 ps. The equivalence proof of that routed netlist gave no
       verdict in two runs of 34 and 39 minutes, both stopped before their
       budget ran out, and the first layout's proof gave none in 47 minutes.
       The layout is also of the RTL before the last fixes of hd_jobs, hd_cb,
       hd_alive, hd_axi and hd_e2e. The small build's units are now kept
       apart through synthesis and layout and proved one at a time. The
       first layout on that path routed clean, but eight of its twelve
       proofs were refused, because dead logic removal left unread output
       bits of the units undriven. The flow now holds those drivers, but no
       layout of the small build has run with it (``syn/README.rst``). The second layout failed
       detailed routing at the pins of a score RAM, which the third layout's
       cure mends (``syn/README.rst``). Every unit of the large build passes.

Weaknesses
----------

.. list-table::
   :header-rows: 1
   :widths: 25 75

   * - Where
     - Weakness
   * - Team simulator
     - ``make test-x`` and ``make test-random-start`` run the top-level
       tests in the team simulator outside CI, four-state from X and two-state
       from a random start state. The unit testbenches run there by hand only.
       Every top-level test of both builds passed from X except the listed
       ``accuracy`` runs, with the measurement tests at 2,000 jobs, on the
       RTL before the tests and fixes of the ``meet_*``, ``review_*`` and
       ``random_full`` groups, and no unknown value reached a control output,
       an accepted AXI or APB beat or a completed read. ``make
       test-random-start`` was not run on that RTL. The team simulator did
       not report a design assertion that Verilator reported (the watchdog
       count bound, since rewritten), so a pass there does not show that
       every assertion held.
   * - Gate-level test
     - ``make gate`` runs ``frame``, ``smoke``, ``reset``, ``e2e``,
       ``alive``, ``safe`` and the eleven ``ctrl_*`` tests on the small
       build's netlist, outside CI, and all 17 passed on the netlist of the
       RTL before the ``meet_*`` and ``review_*`` fixes. It leaves out the
       design's assertions, the formal checkers bound into the units and the
       codebook backdoor, so ``reload``, ``selftest`` and ``corner`` cannot run
       on the netlist, and the other top-level tests were not run there. The
       large build's netlist is not simulated.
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
     - ``random`` and ``random_full`` accept either outcome where a skip count
       already at SKIP_LIMIT fails again, because the stream checks leave open
       whether that raises the resync source again. ``random_full`` accepts
       ECC_CORR up to one higher for each poisoned job that names the flipped
       bank, because the specification does not say whether a poisoned job
       reads the codebook. Both check angles only of jobs whose scene has a
       model expectation. ``random_full`` runs the self-test on bank 0 only,
       so a self-test that meets a reload of its bank is left to
       ``selftest``. A hidden counter, data ID or length fault is caught
       object by object only when the fault pair is idle at the header beat
       and the object's other fault shows more than 32 cycles later, and
       otherwise by the sticky status of its round.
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
   * - RING_SIZE refusal
     - A RING_SIZE write is refused while a granted descriptor read of the
       ring is outstanding, which RING_STATUS shows only once the descriptor
       lands, so the host learns of it from the refusal.
   * - Engine reset and ECC
     - Codebook reads still in the decoder stages of hd_cb at the engine
       clear are dropped, so ECC_CORR, ECC_UNCORR and ECC_LAST can miss up to
       three reads, and an uncorrectable word among them leaves its bank
       VALID until the next read finds it. Found by reading, not by a test.
   * - DESC_BASE write
     - A descriptor prefetch granted in the cycle in which a DESC_BASE write
       completes still reads from the old base. Found by reading, not by a
       test.
   * - Safe state entry
     - ARVALID can first rise in the first cycle of the safe state, because
       the read was issued on a decision of the cycle of the event. Found by
       reading, not by a test.
   * - Own alive counter
     - After a stage-watchdog hang the own alive counter stays held when the
       stage moves again, until an engine reset or ``rst_ni``. The
       specification does not say which is meant.
